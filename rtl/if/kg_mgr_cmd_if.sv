// Channel manager command port

interface kg_mgr_cmd_if;
  import kg_pkg::*;
  import kg_build_pkg::*;

  // Requests and channel state
  logic                           enable;
  gen_t        [NUM_CHANNELS-1:0] gen;
  logic        [NUM_CHANNELS-1:0] active;
  logic        [NUM_CHANNELS-1:0] antenna;
  logic                           release_any;
  channel_t                       release_channel;
  logic                           handoff_request;
  host_cmd_t                      handoff_cmd;
  logic                           handoff_reacq;
  logic                           handoff_no_channel;
  gen_t                           handoff_gen;
  logic                           predict_request;
  channel_t                       predict_channel;
  gen_t                           predict_gen;
  sample_n_t                      predict_epoch;
  logic signed [ CARR_RATE_W-1:0] predict_carr_rate;

  // Admissions and decisions
  logic                           admit_release;
  logic                           handoff_admit;
  logic                           predict_admit;
  logic                           decide_accept;
  logic                           decide_error;
  logic                           decide_new_gen;
  logic                           decide_event;
  mgr_event_e                     decide_event_kind;
  mgr_action_e                    decide_action;
  gen_t                           decide_gen;
  logic        [   ANTENNA_W-1:0] decide_antenna;
  // The manager reads only the channel, operation, codes and settings of the decided command
  /* verilator lint_off UNUSEDSIGNAL */
  host_cmd_t                      decide_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Finished predictions
  logic                           done_valid;
  channel_t                       done_channel;
  gen_t                           done_gen;
  logic                           done_phase_ok;
  logic        [  CHIP_IDX_W-1:0] done_chip;
  logic        [             1:0] done_quarter;

  logic                           busy;

  modport manager(
      output enable,
      output gen,
      output active,
      output antenna,
      output release_any,
      output release_channel,
      output handoff_request,
      output handoff_cmd,
      output handoff_reacq,
      output handoff_no_channel,
      output handoff_gen,
      output predict_request,
      output predict_channel,
      output predict_gen,
      output predict_epoch,
      output predict_carr_rate,
      input admit_release,
      input handoff_admit,
      input predict_admit,
      input decide_accept,
      input decide_error,
      input decide_new_gen,
      input decide_event,
      input decide_event_kind,
      input decide_action,
      input decide_gen,
      input decide_antenna,
      input decide_cmd,
      input done_valid,
      input done_channel,
      input done_gen,
      input done_phase_ok,
      input done_chip,
      input done_quarter,
      input busy
  );

  modport pipe(
      input enable,
      input gen,
      input active,
      input antenna,
      input release_any,
      input release_channel,
      input handoff_request,
      input handoff_cmd,
      input handoff_reacq,
      input handoff_no_channel,
      input handoff_gen,
      input predict_request,
      input predict_channel,
      input predict_gen,
      input predict_epoch,
      input predict_carr_rate,
      output admit_release,
      output handoff_admit,
      output predict_admit,
      output decide_accept,
      output decide_error,
      output decide_new_gen,
      output decide_event,
      output decide_event_kind,
      output decide_action,
      output decide_gen,
      output decide_antenna,
      output decide_cmd,
      output done_valid,
      output done_channel,
      output done_gen,
      output done_phase_ok,
      output done_chip,
      output done_quarter,
      output busy
  );
endinterface
