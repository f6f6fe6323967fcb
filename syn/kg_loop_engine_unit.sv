// Loop engine for unit synthesis

module kg_loop_engine_unit
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   slot_start,
    input  sample_n_t                              slot_sample_n,
    input  cplx_sample_t     [   NUM_ANTENNAS-1:0] slot_sample,
    input  logic             [   NUM_ANTENNAS-1:0] slot_notch_flag,
    input  logic             [CYCLE_IN_SLOT_W-1:0] slot_cycle,
    input  logic                                   dump_events_valid,
    input  dump_event_t                            dump_events_data,
    output logic                                   dump_events_ready,
    output logic                                   dump_rd_req,
    output lane_t                                  dump_rd_lane,
    output slot_t                                  dump_rd_slot,
    input  logic                                   dump_rd_rvalid,
    input  dump_taps_t                             dump_rd_taps,
    input  logic                                   loop_cmds_valid,
    input  loop_cmd_t                              loop_cmds_data,
    output logic                                   loop_cmds_ready,
    output logic                                   loop_update_valid,
    output lane_t                                  loop_update_lane,
    output slot_t                                  loop_update_slot,
    output gen_t                                   loop_update_gen,
    output sample_n_t                              loop_update_apply_sample,
    output loop_update_t                           loop_update_payload,
    input  logic                                   loop_update_ready,
    output logic                                   track_records_valid,
    output entry_t                                 track_records_data,
    input  logic                                   track_records_ready,
    output logic                                   loss_events_valid,
    output loss_event_t                            loss_events_data,
    input  logic                                   loss_events_ready,
    output logic                                   sync_reqs_valid,
    output sync_req_t                              sync_reqs_data,
    input  logic                                   sync_reqs_ready,
    input  logic                                   sync_results_valid,
    input  sync_result_t                           sync_results_data,
    output logic                                   sync_results_ready,
    input  loop_global_cfg_t                       cfg,
    input  loop_pullin_cfg_t                       pullin_cfg,
    output loop_status_t                           status,
    output logic                                   loss_event_pulse,
    output logic                                   sync_event
);

  // Register every port, so timing shows only paths that start and end on registers
  kg_slot_if slot ();
  kg_stream_if #(.T(dump_event_t)) dump_events ();
  kg_dump_rd_if dump_rd ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_update_if #(.T(loop_update_t)) loop_update ();
  kg_stream_if #(.T(entry_t)) track_records ();
  kg_stream_if #(.T(loss_event_t)) loss_events ();
  kg_stream_if #(.T(sync_req_t)) sync_reqs ();
  kg_stream_if #(.T(sync_result_t)) sync_results ();
  loop_global_cfg_t cfg_q;
  loop_pullin_cfg_t pullin_cfg_q;
  loop_status_t status_d;
  logic loss_event_pulse_d;
  logic sync_event_d;

  // Take the inputs
  always_ff @(posedge clk) begin
    slot.slot_start <= slot_start;
    slot.sample_n <= slot_sample_n;
    slot.sample <= slot_sample;
    slot.notch_flag <= slot_notch_flag;
    slot.cycle <= slot_cycle;
    dump_events.valid <= dump_events_valid;
    dump_events.data <= dump_events_data;
    dump_rd.rvalid <= dump_rd_rvalid;
    dump_rd.taps <= dump_rd_taps;
    loop_cmds.valid <= loop_cmds_valid;
    loop_cmds.data <= loop_cmds_data;
    loop_update.ready <= loop_update_ready;
    track_records.ready <= track_records_ready;
    loss_events.ready <= loss_events_ready;
    sync_reqs.ready <= sync_reqs_ready;
    sync_results.valid <= sync_results_valid;
    sync_results.data <= sync_results_data;
    cfg_q <= cfg;
    pullin_cfg_q <= pullin_cfg;
  end

  kg_loop_engine u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot            (slot.sink),
      .dump_events     (dump_events.sink),
      .dump_rd         (dump_rd.reader),
      .loop_cmds       (loop_cmds.sink),
      .loop_update     (loop_update.source),
      .track_records   (track_records.source),
      .loss_events     (loss_events.source),
      .sync_reqs       (sync_reqs.source),
      .sync_results    (sync_results.sink),
      .cfg             (cfg_q),
      .pullin_cfg      (pullin_cfg_q),
      .status          (status_d),
      .loss_event_pulse(loss_event_pulse_d),
      .sync_event      (sync_event_d)
  );

  // Drive the outputs
  always_ff @(posedge clk) begin
    dump_events_ready <= dump_events.ready;
    dump_rd_req <= dump_rd.req;
    dump_rd_lane <= dump_rd.lane;
    dump_rd_slot <= dump_rd.slot;
    loop_cmds_ready <= loop_cmds.ready;
    loop_update_valid <= loop_update.valid;
    loop_update_lane <= loop_update.lane;
    loop_update_slot <= loop_update.slot;
    loop_update_gen <= loop_update.gen;
    loop_update_apply_sample <= loop_update.apply_sample;
    loop_update_payload <= loop_update.payload;
    track_records_valid <= track_records.valid;
    track_records_data <= track_records.data;
    loss_events_valid <= loss_events.valid;
    loss_events_data <= loss_events.data;
    sync_reqs_valid <= sync_reqs.valid;
    sync_reqs_data <= sync_reqs.data;
    sync_results_ready <= sync_results.ready;
    status <= status_d;
    loss_event_pulse <= loss_event_pulse_d;
    sync_event <= sync_event_d;
  end

endmodule
