// Measurement latch checker bind

bind kg_meas_latch kg_meas_latch_chk #(
    .OUT_DEPTH (OUT_DEPTH),
    .LEVEL_W   (OUT_LEVEL_W),
    .ARM_WINDOW(ARM_WINDOW)
) u_meas_latch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .arm           (capture.arm),
    .done          (capture.done),
    .epoch_sample  (capture.epoch_sample),
    .now_sample    (now_sample),
    .req           (capture.req),
    .out_push      (out_push),
    .out_push_ready(out_push_ready),
    .outstanding   (outstanding),
    .records_valid (records.valid),
    .records_ready (records.ready),
    .records_data  (records.data)
);
