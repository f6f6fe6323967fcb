// Correlator lane array

module kg_lane_array
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           kg_slot_if.sink                      slot,
           kg_code_rd_if.client                 code_rd,
           kg_update_if.sink                    cmd_update,
           kg_update_if.sink                    loop_update,
           kg_stream_if.source                  dump_events,
           kg_dump_rd_if.lanes                  dump_rd,
           kg_capture_if.lanes                  capture,
    output lane_status_t        [NUM_LANES-1:0] lane_status,
    output logic                                late_update_event
);

  logic         [NUM_LANES-1:0] cmd_ready;
  logic         [NUM_LANES-1:0] loop_ready;
  logic         [NUM_LANES-1:0] event_valid;
  dump_event_t  [NUM_LANES-1:0] event_data;
  logic         [NUM_LANES-1:0] sample_done;
  dump_taps_t   [NUM_LANES-1:0] dump_taps;
  logic         [NUM_LANES-1:0] capture_done;
  capture_t     [NUM_LANES-1:0] capture_state;
  logic         [NUM_LANES-1:0] late_event;
  logic                         cmd_lane_valid;
  logic                         loop_lane_valid;
  logic                         dump_read_pending;
  lane_t                        dump_read_lane;
  logic                         capture_read_pending;
  lane_t                        capture_read_lane;
  lane_cmd_t                    cmd_payload;
  loop_update_t                 loop_payload;

  assign cmd_payload = cmd_update.payload;
  assign loop_payload = loop_update.payload;

  // Route updates by lane; a lane number past the array is taken and dropped
  assign cmd_lane_valid = (int'(cmd_update.lane) < NUM_LANES);
  assign loop_lane_valid = (int'(loop_update.lane) < NUM_LANES);
  always_comb begin
    cmd_update.ready  = rst_n && !cmd_lane_valid;
    loop_update.ready = rst_n && !loop_lane_valid;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (int'(cmd_update.lane) == l) cmd_update.ready = rst_n && cmd_ready[l];
      if (int'(loop_update.lane) == l) loop_update.ready = rst_n && loop_ready[l];
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    kg_lane #(
        .LANE_INDEX(l)
    ) u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slot_start          (slot.slot_start),
        .slot_sample_n       (slot.sample_n),
        .slot_sample         (slot.sample),
        .rd_req              (code_rd.req[l]),
        .rd_store            (code_rd.store[l]),
        .rd_addr             (code_rd.addr[l]),
        .rd_gnt              (code_rd.gnt[l]),
        .rd_rvalid           (code_rd.rvalid[l]),
        .rd_data             (code_rd.rdata),
        .store_ready         (code_rd.ready),
        .cmd_valid           (cmd_update.valid && (int'(cmd_update.lane) == l)),
        .cmd_slot            (cmd_update.slot),
        .cmd_gen             (cmd_update.gen),
        .cmd_apply_sample    (cmd_update.apply_sample),
        .cmd_payload         (cmd_payload),
        .cmd_ready           (cmd_ready[l]),
        .loop_valid          (loop_update.valid && (int'(loop_update.lane) == l)),
        .loop_slot           (loop_update.slot),
        .loop_gen            (loop_update.gen),
        .loop_apply_sample   (loop_update.apply_sample),
        .loop_payload        (loop_payload),
        .loop_ready          (loop_ready[l]),
        .event_valid         (event_valid[l]),
        .event_data          (event_data[l]),
        .sample_done         (sample_done[l]),
        .dump_read_req       (dump_rd.req && (int'(dump_rd.lane) == l)),
        .dump_read_slot      (dump_rd.slot),
        .dump_read_taps      (dump_taps[l]),
        .capture_arm         (capture.arm),
        .capture_epoch_sample(capture.epoch_sample),
        .capture_done        (capture_done[l]),
        .capture_read_req    (capture.req && (int'(capture.lane) == l)),
        .capture_read_slot   (capture.slot),
        .capture_read_data   (capture_state[l]),
        .status              (lane_status[l]),
        .late_event          (late_event[l])
    );
  end

  assign late_update_event = (late_event != '0);
  assign capture.done = (capture_done == '1);

  // Merge the lanes' dumps in sample, lane, slot order
  kg_dump_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_data (event_data),
      .sample_done(sample_done == '1),
      .out_valid  (dump_events.valid),
      .out_ready  (dump_events.ready),
      .out_data   (dump_events.data)
  );

  // Select the lane of a read one cycle on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_read_pending    <= 1'b0;
      capture_read_pending <= 1'b0;
      dump_rd.rvalid       <= 1'b0;
      capture.rvalid       <= 1'b0;
    end else begin
      dump_read_pending    <= dump_rd.req;
      capture_read_pending <= capture.req;
      dump_rd.rvalid       <= dump_read_pending;
      capture.rvalid       <= capture_read_pending;
    end
  end

  always_ff @(posedge clk) begin
    dump_read_lane    <= dump_rd.lane;
    capture_read_lane <= capture.lane;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (dump_read_pending && int'(dump_read_lane) == l) dump_rd.taps <= dump_taps[l];
      if (capture_read_pending && int'(capture_read_lane) == l) capture.state <= capture_state[l];
    end
  end

endmodule
