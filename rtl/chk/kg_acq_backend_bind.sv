// Acquisition back-end checker binds

bind kg_acq_backend kg_acq_backend_chk u_backend_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psum_valid    (psum.valid),
    .psum_buffer   (psum.buffer),
    .psum_ms       (psum.ms),
    .buf_free      (buf_free),
    .passes_valid  (passes.valid),
    .passes_ready  (passes.ready),
    .passes_data   (passes.data),
    .peaks_valid   (peaks.valid),
    .peaks_ready   (peaks.ready),
    .peaks_data    (peaks.data),
    .feed_active   (feed_active),
    .read_buffer   (pass_q.psum_buffer),
    .release_en    (release_en),
    .release_buffer(pass_q.psum_buffer),
    .fft_in_valid  (fft_in_valid),
    .fft_in_pos    (fft_in_pos),
    .noncoh_read   (u_noncoh.read_now),
    .noncoh_write  (u_noncoh.write_now)
);

bind kg_acq_tracker kg_acq_tracker_chk u_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entry_valid({entries[3].valid, entries[2].valid, entries[1].valid, entries[0].valid}),
    .entry_power({entries[3].power, entries[2].power, entries[1].power, entries[0].power}),
    .entry_phase({entries[3].phase, entries[2].phase, entries[1].phase, entries[0].phase}),
    .entry_doppler({entries[3].doppler, entries[2].doppler, entries[1].doppler, entries[0].doppler})
);
