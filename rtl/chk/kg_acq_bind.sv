// Acquisition checker binds

bind kg_acq_ctrl kg_acq_chk #(
    .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
) u_acq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .jobs_ready    (jobs.ready),
    .pass_valid    (passes.valid),
    .pass_ready    (passes.ready),
    .pass_data     (passes.data),
    .result_valid  (results.valid),
    .result_ready  (results.ready),
    .result_data   (results.data),
    .peaks_valid   (peaks.valid),
    .peaks_ready   (peaks.ready),
    .done_event    (done_event),
    .freeze        (freeze),
    .capture_bank  (capture_bank),
    .capture_count (bank_count[capture_bank]),
    .need          (need),
    .in_flight     (in_flight),
    .outstanding_0 (outstanding[0]),
    .outstanding_1 (outstanding[1]),
    .read_hold     (read_hold),
    .pass_done     (pass_done),
    .pass_done_bank(pass_done_bank),
    .frozen_valid  (frozen_valid),
    .bank_antenna  (bank_antenna),
    .bank_count    (bank_count),
    .job_noncoh    (job.noncoh_count),
    .job_antenna   (job.antenna)
);

bind kg_acq_snapshot kg_acq_snapshot_chk #(
    .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
) u_acq_snapshot_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .decim_valid  (decim.valid && enable),
    .start        (snap.start),
    .start_bank   (snap.bank),
    .read_hold    (read_hold),
    .snap_valid   (snap.valid),
    .reading      (read_active || out_pending || snap.valid),
    .read_active  (read_active),
    .read_bank    (read_bank),
    .sample_in    (sample_in),
    .target       (target),
    .merge_pending(merge_pending),
    .merge_bank   (merge_bank),
    .bank_count   (bank_count)
);
