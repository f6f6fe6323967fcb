// Lane checker binds

bind kg_lane_array kg_lane_chk u_lane_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .events_valid  (dump_events.valid),
    .events_ready  (dump_events.ready),
    .events_data   (dump_events.data),
    .dump_req      (dump_rd.req),
    .dump_rvalid   (dump_rd.rvalid),
    .capture_req   (capture.req),
    .capture_rvalid(capture.rvalid),
    .capture_done  (capture.done),
    .capture_arm   (capture.arm),
    .capture_sample(capture.epoch_sample),
    .cmd_ready     (cmd_update.ready),
    .loop_ready    (loop_update.ready)
);

bind kg_lane_nco kg_lane_nco_chk u_lane_nco_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_ready    (cmd_ready),
    .cmd_full     (cmd_full_q[cmd_slot]),
    .loop_valid   (loop_valid),
    .loop_ready   (loop_ready),
    .loop_full    (loop_full_q[loop_slot]),
    .load_valid   (load_valid),
    .load_ready   (load_ready),
    .start_offered(cmd_payload.op == CMD_START),
    .seq_valid    (seq_valid),
    .seq_slot     (seq_slot),
    .out_last     (out_last),
    .g_active     (g_active),
    .cmd_applied  (b_valid && b_cmd_apply),
    .cmd_start    (b_cmd.op == CMD_START),
    .cmd_stop     (b_cmd.op == CMD_STOP),
    .cmd_move     (b_cmd.op == CMD_MOVE),
    .cmd_late     (b_cmd_late),
    .loop_taken   (b_loop_take),
    .loop_late    (b_loop_late),
    .loop_stale   (b_loop_stale)
);

bind kg_lane_accum kg_lane_store_chk u_lane_store_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_dump(write_dump),
    .write_slot(in_slot),
    .unread    (unread_q[in_slot]),
    .read_req  (read_req),
    .read_slot (read_slot)
);

bind kg_dump_queue kg_lane_queue_chk u_lane_queue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .event_valid     (event_valid),
    .lane_push_ready (lane_push_ready),
    .batch_push      (batch_push),
    .batch_push_ready(batch_push_ready),
    .draining        (draining_q),
    .select          (select),
    .lane_pop_valid  (lane_pop_valid),
    .event_data      (event_data),
    .sample_done     (sample_done),
    .advance         (advance),
    .lane_pop_data   (lane_pop_data),
    .open_count      (sample_count_q),
    .batch_count     (sample_count),
    .remaining       (remaining_q),
    .total           (total_q)
);
