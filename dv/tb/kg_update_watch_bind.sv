// Latency monitor bind

bind kg_loop_engine kg_update_watch u_update_watch (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_start    (slot.slot_start),
    .sample_n      (slot.sample_n),
    .cycle_in_slot (slot.cycle),
    .dump_valid    (dump_events.valid),
    .dump_ready    (dump_events.ready),
    .dump_data     (dump_events.data),
    .update_valid  (loop_update.valid),
    .update_ready  (loop_update.ready),
    .update_lane   (loop_update.lane),
    .update_slot   (loop_update.slot),
    .update_gen    (loop_update.gen),
    .update_apply  (loop_update.apply_sample),
    .update_payload(loop_update.payload)
);
