// Register file checker bind

bind kg_regfile kg_regfile_chk u_regfile_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (s_axil_awvalid),
    .awready      (s_axil_awready),
    .awaddr       (s_axil_awaddr),
    .wready       (s_axil_wready),
    .arvalid      (s_axil_arvalid),
    .arready      (s_axil_arready),
    .araddr       (s_axil_araddr),
    .bvalid       (s_axil_bvalid),
    .bready       (s_axil_bready),
    .bresp        (s_axil_bresp),
    .rvalid       (s_axil_rvalid),
    .rready       (s_axil_rready),
    .rdata        (s_axil_rdata),
    .rresp        (s_axil_rresp),
    .cmd_valid    (host_cmds.valid),
    .cmd_ready    (host_cmds.ready),
    .cmd_data     (host_cmds.data),
    .commit_busy  (commit_busy),
    .commit_refuse(commit_refuse),
    .write_commit (write_commit),
    .irq_status   (irq_status),
    .irq_events   (irq_events),
    .irq_clear    (irq_clear),
    .job_valid    (host_jobs.valid),
    .job_ready    (host_jobs.ready),
    .event_pop    (event_pop_pulse),
    .counter_clear(acq_clear_pulse),
    .steer_write  (steer_pulse),
    .time_mark_ack(tmark_ack_pulse)
);

bind kg_regfile_banks kg_regfile_banks_chk u_regfile_banks_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_active(commit_active),
    .commit_start (commit_start),
    .commit_busy  (commit_busy),
    .read_grant   (read_grant),
    .write_grant  (write_grant),
    .read_request (read_request),
    .write_fetch  (write_fetch)
);
