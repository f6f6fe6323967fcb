// Search job queue checker bind

bind kg_mgr_jobs kg_mgr_jobs_chk #(
    .DEPTH(DEPTH)
) u_jobs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .host_push    (host_jobs.valid && host_jobs.ready && queue_push_ready),
    .host_data    (host_jobs.data),
    .queue_pop    (queue_pop),
    .acq_valid    (acq_jobs.valid),
    .acq_ready    (acq_jobs.ready),
    .acq_data     (acq_jobs.data),
    .reacq_valid  (reacq_valid),
    .reacq_ready  (reacq_ready),
    .reacq_job    (reacq_job),
    .reacq_reuse  (reacq_reuse),
    .reacq_window (reacq_window),
    .banks        (banks),
    .reacq_waiting(reacq_waiting),
    .reacq_slot   (reacq_slot),
    .out_valid    (out_valid),
    .out_reuse    (out_reuse),
    .offered      (offered),
    .out_job      (out_job)
);
