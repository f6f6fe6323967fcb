// Search array checker binds

bind kg_acq_array kg_acq_array_chk u_acq_array_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_valid      (passes.valid),
    .pass_ready      (passes.ready),
    .pass_data       (offered),
    .done_valid      (done.valid),
    .done_ready      (done.ready),
    .done_data       (done_pass),
    .buf_free        (buf_free),
    .claimed         (claimed),
    .accept          (accept),
    .choice          (choice),
    .running         (state == ARRAY_RUN),
    .stepping        (step0),
    .stepping_allowed(state == ARRAY_PREROLL || state == ARRAY_RUN),
    .snap_valid      (snap.valid),
    .close_valid     (stage2.valid && stage2.last),
    .root_drain      (root_drain),
    .psum_valid      (psum.valid),
    .psum_buffer     (psum.buffer),
    .psum_ms         (psum.ms),
    .psum_hyp        (psum.hyp),
    .pass_written    (pass_written),
    .done_push_ready (done_push_ready)
);

bind kg_acq_chip_fetch kg_acq_fetch_chk #(
    .BUFFER_BITS(BUFFER_BITS)
) u_acq_fetch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (code_rd.req[0]),
    .gnt          (code_rd.gnt[0]),
    .addr         (code_rd.addr[0]),
    .rvalid       (code_rd.rvalid[0]),
    .landing_valid(landing.valid),
    .consume      (consume),
    .held_a       (held[0]),
    .held_b       (held[1])
);
