// Loop engine checker bind

bind kg_loop_engine kg_loop_engine_chk #(
    .DUMP_RD_LATENCY(DUMP_RD_LATENCY),
    .BEAT           (BEAT)
) u_loop_engine_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .slot_start         (slot.slot_start),
    .sample_n           (slot.sample_n),
    .dump_valid         (dump_events.valid),
    .dump_ready         (dump_events.ready),
    .dump_data          (dump_events.data),
    .cmd_valid          (loop_cmds.valid),
    .cmd_ready          (loop_cmds.ready),
    .cmd_data           (loop_cmds.data),
    .rd_req             (dump_rd.req),
    .rd_rvalid          (dump_rd.rvalid),
    .update_valid       (loop_update.valid),
    .update_ready       (loop_update.ready),
    .update_lane        (loop_update.lane),
    .update_slot        (loop_update.slot),
    .update_gen         (loop_update.gen),
    .update_apply_sample(loop_update.apply_sample),
    .update_payload     (loop_update.payload),
    .record_valid       (track_records.valid),
    .record_ready       (track_records.ready),
    .record_data        (track_records.data),
    .loss_valid         (loss_events.valid),
    .loss_ready         (loss_events.ready),
    .loss_data          (loss_events.data),
    .apply_delay        (cfg.apply_delay),
    .phase              (phase),
    .divide_out_valid   (divide_out_valid)
);
