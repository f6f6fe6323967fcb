// Channel manager for unit synthesis

module kg_chan_mgr_unit
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               slot_start,
    input  sample_n_t                          slot_sample_n,
    input  cplx_sample_t [   NUM_ANTENNAS-1:0] slot_sample,
    input  logic         [CYCLE_IN_SLOT_W-1:0] slot_cycle,
    input  logic                               host_cmds_valid,
    input  host_cmd_t                          host_cmds_data,
    output logic                               host_cmds_ready,
    input  logic                               host_jobs_valid,
    input  acq_job_t                           host_jobs_data,
    output logic                               host_jobs_ready,
    output logic                               lane_cmd_valid,
    output lane_t                              lane_cmd_lane,
    output slot_t                              lane_cmd_slot,
    output gen_t                               lane_cmd_gen,
    output sample_n_t                          lane_cmd_apply_sample,
    output lane_cmd_t                          lane_cmd_payload,
    input  logic                               lane_cmd_ready,
    output logic                               loop_cmds_valid,
    output loop_cmd_t                          loop_cmds_data,
    input  logic                               loop_cmds_ready,
    input  logic                               loss_events_valid,
    input  loss_event_t                        loss_events_data,
    output logic                               loss_events_ready,
    output logic                               acq_jobs_valid,
    output acq_job_t                           acq_jobs_data,
    input  logic                               acq_jobs_ready,
    output acq_hint_t                          acq_hint,
    input  logic                               acq_results_valid,
    input  acq_result_t                        acq_results_data,
    output logic                               acq_results_ready,
    input  logic                               notch_valid,
    input  notch_event_t                       notch_data,
    input  logic                               notch_drop,
    output logic                               notch_ready,
    input  handoff_cfg_t                       handoff_cfg,
    input  reacq_cfg_t                         reacq_cfg,
    input  acq_banks_t                         acq_banks,
    input  logic                               event_pop,
    output mgr_status_t                        status,
    output logic                               cmd_error_event,
    output logic                               job_refused_event,
    output logic                               mgr_event,
    output logic                               notch_event
);

  // Register every port, so timing shows only paths that start and end on registers
  kg_slot_if slot ();
  kg_stream_if #(.T(host_cmd_t)) host_cmds ();
  kg_stream_if #(.T(acq_job_t)) host_jobs ();
  kg_update_if #(.T(lane_cmd_t)) lane_cmd ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_stream_if #(.T(loss_event_t)) loss_events ();
  kg_stream_if #(.T(acq_job_t)) acq_jobs ();
  kg_stream_if #(.T(acq_result_t)) acq_results ();
  kg_notch_if notch ();
  acq_hint_t hint;
  handoff_cfg_t handoff_cfg_q;
  reacq_cfg_t reacq_cfg_q;
  acq_banks_t acq_banks_q;
  logic event_pop_q;
  mgr_status_t status_d;
  logic cmd_error_d;
  logic job_refused_d;
  logic mgr_event_d;
  logic notch_event_d;

  // Take the inputs
  always_ff @(posedge clk) begin
    slot.slot_start <= slot_start;
    slot.sample_n <= slot_sample_n;
    slot.sample <= slot_sample;
    slot.cycle <= slot_cycle;
    slot.notch_flag <= '0;
    host_cmds.valid <= host_cmds_valid;
    host_cmds.data <= host_cmds_data;
    host_jobs.valid <= host_jobs_valid;
    host_jobs.data <= host_jobs_data;
    lane_cmd.ready <= lane_cmd_ready;
    loop_cmds.ready <= loop_cmds_ready;
    loss_events.valid <= loss_events_valid;
    loss_events.data <= loss_events_data;
    acq_jobs.ready <= acq_jobs_ready;
    acq_results.valid <= acq_results_valid;
    acq_results.data <= acq_results_data;
    notch.valid <= notch_valid;
    notch.event_data <= notch_data;
    notch.drop <= notch_drop;
    handoff_cfg_q <= handoff_cfg;
    reacq_cfg_q <= reacq_cfg;
    acq_banks_q <= acq_banks;
    event_pop_q <= event_pop;
  end

  kg_chan_mgr u_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot             (slot.sink),
      .host_cmds        (host_cmds.sink),
      .host_jobs        (host_jobs.sink),
      .lane_cmd         (lane_cmd.source),
      .loop_cmds        (loop_cmds.source),
      .loss_events      (loss_events.sink),
      .acq_jobs         (acq_jobs.source),
      .acq_hint         (hint),
      .acq_results      (acq_results.sink),
      .notch            (notch.sink),
      .handoff_cfg      (handoff_cfg_q),
      .reacq_cfg        (reacq_cfg_q),
      .acq_banks        (acq_banks_q),
      .event_pop        (event_pop_q),
      .status           (status_d),
      .cmd_error_event  (cmd_error_d),
      .job_refused_event(job_refused_d),
      .mgr_event        (mgr_event_d),
      .notch_event      (notch_event_d)
  );

  // Drive the outputs
  always_ff @(posedge clk) begin
    host_cmds_ready <= host_cmds.ready;
    host_jobs_ready <= host_jobs.ready;
    lane_cmd_valid <= lane_cmd.valid;
    lane_cmd_lane <= lane_cmd.lane;
    lane_cmd_slot <= lane_cmd.slot;
    lane_cmd_gen <= lane_cmd.gen;
    lane_cmd_apply_sample <= lane_cmd.apply_sample;
    lane_cmd_payload <= lane_cmd.payload;
    loop_cmds_valid <= loop_cmds.valid;
    loop_cmds_data <= loop_cmds.data;
    loss_events_ready <= loss_events.ready;
    acq_jobs_valid <= acq_jobs.valid;
    acq_jobs_data <= acq_jobs.data;
    acq_hint <= hint;
    acq_results_ready <= acq_results.ready;
    notch_ready <= notch.ready;
    status <= status_d;
    cmd_error_event <= cmd_error_d;
    job_refused_event <= job_refused_d;
    mgr_event <= mgr_event_d;
    notch_event <= notch_event_d;
  end

endmodule
