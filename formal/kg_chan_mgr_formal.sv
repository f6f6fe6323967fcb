// Channel manager ownership proof harness

module kg_chan_mgr_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  bit CHECK_RELEASE = 1'b1,
    parameter  bit CHECK_WAIT    = 1'b1,
    localparam int WAIT_W        = $clog2(NUM_CHANNELS + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input sample_n_t    sample_n,
    input logic         host_cmd_valid,
    input host_cmd_t    host_cmd,
    input logic         host_job_valid,
    input acq_job_t     host_job,
    input logic         lane_ready,
    input logic         loop_ready,
    input logic         loss_valid,
    input loss_event_t  loss_event,
    input logic         acq_job_ready,
    input logic         acq_result_valid,
    input acq_result_t  acq_result,
    input handoff_cfg_t handoff_cfg,
    input reacq_cfg_t   reacq_cfg,
    input acq_banks_t   acq_banks,
    input logic         event_pop
);

  kg_slot_if slot ();
  kg_stream_if #(.T(host_cmd_t)) host_cmds ();
  kg_stream_if #(.T(acq_job_t)) host_jobs ();
  kg_update_if #(.T(lane_cmd_t)) lane_cmd ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_stream_if #(.T(loss_event_t)) loss_events ();
  kg_stream_if #(.T(acq_job_t)) acq_jobs ();
  kg_stream_if #(.T(acq_result_t)) acq_results ();
  kg_notch_if notch ();

  acq_hint_t                   acq_hint;
  mgr_status_t                 status;
  logic                        cmd_error_event;
  logic                        job_refused_event;
  logic                        mgr_event;
  logic                        notch_event;
  logic                        started = 1'b0;
  logic     [NUM_CHANNELS-1:0] lost;
  logic     [     WAIT_W-1:0] wait_picks [NUM_CHANNELS];

  assign slot.slot_start     = 1'b0;
  assign slot.sample_n       = sample_n;
  assign slot.sample         = '0;
  assign slot.cycle          = '0;
  assign slot.notch_flag     = '0;
  assign notch.valid         = 1'b0;
  assign notch.event_data    = '0;
  assign notch.drop          = 1'b0;
  assign host_cmds.valid     = host_cmd_valid;
  assign host_cmds.data      = host_cmd;
  assign host_jobs.valid     = host_job_valid;
  assign host_jobs.data      = host_job;
  assign lane_cmd.ready      = lane_ready;
  assign loop_cmds.ready     = loop_ready;
  assign loss_events.valid   = loss_valid;
  assign loss_events.data    = loss_event;
  assign acq_jobs.ready      = acq_job_ready;
  assign acq_results.valid   = acq_result_valid;
  assign acq_results.data    = acq_result;

  kg_chan_mgr u_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot             (slot),
      .host_cmds        (host_cmds),
      .host_jobs        (host_jobs),
      .lane_cmd         (lane_cmd),
      .loop_cmds        (loop_cmds),
      .loss_events      (loss_events),
      .acq_jobs         (acq_jobs),
      .acq_hint         (acq_hint),
      .acq_banks        (acq_banks),
      .acq_results      (acq_results),
      .notch            (notch),
      .handoff_cfg      (handoff_cfg),
      .reacq_cfg        (reacq_cfg),
      .event_pop        (event_pop),
      .status           (status),
      .cmd_error_event  (cmd_error_event),
      .job_refused_event(job_refused_event),
      .mgr_event        (mgr_event),
      .notch_event      (notch_event)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Report loss once per generation as the loop engine does
  // A channel leaves the locked or pull-in state once, and a stale generation is discarded by
  // the manager, so only the first current loss of a generation is allowed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (u_mgr.cmd.decide_new_gen && int'(u_mgr.decide_channel) == c) lost[c] <= 1'b0;
        else if (u_mgr.loss_current && int'(u_mgr.loss_event.channel) == c) lost[c] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (lost[c]) assume (!(u_mgr.loss_current && int'(u_mgr.loss_event.channel) == c));
      end
    end
  end

  // Check channel ownership
  // A channel waits for a search, is searched or waits for release, never two at once, and
  // only while it is active, so no host start or search job can take it. Its wait for a new
  // capture is kept only while its search is pending.
  always_comb begin
    if (started && rst_n) begin
      a_active_allocated : assert ((u_mgr.active & ~u_mgr.allocated) == '0);
      a_pending_active : assert ((u_mgr.reacq_pending & ~u_mgr.active) == '0);
      a_search_active : assert ((u_mgr.reacq_search & ~u_mgr.active) == '0);
      if (CHECK_RELEASE) begin
        a_release_active : assert ((u_mgr.release_pending & ~u_mgr.active) == '0);
      end
      a_pending_disjoint : assert ((u_mgr.reacq_pending & u_mgr.release_pending) == '0);
      a_search_disjoint : assert ((u_mgr.reacq_pending & u_mgr.reacq_search) == '0);
      a_search_release : assert ((u_mgr.reacq_search & u_mgr.release_pending) == '0);
      a_wait_pending : assert ((u_mgr.reacq_wait & ~u_mgr.reacq_pending) == '0);
    end
  end

  // Count the picks of other channels while a channel can be served
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    always_ff @(posedge clk) begin
      if (!rst_n || !u_mgr.reacq_eligible[channel]) begin
        wait_picks[channel] <= '0;
      end else if (u_mgr.reacq_pick && int'(u_mgr.reacq_channel) != channel) begin
        wait_picks[channel] <= wait_picks[channel] + 1'b1;
      end
    end

    always_comb begin
      if (CHECK_WAIT && started && rst_n) begin
        a_reacq_wait : assert (wait_picks[channel] < WAIT_W'(NUM_CHANNELS));
      end
    end
  end

endmodule
