// Channel manager command pipeline

module kg_mgr_cmd
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          kg_slot_if.sink     slot,
          kg_stream_if.sink   host_cmds,
          kg_update_if.source lane_cmd,
          kg_stream_if.source loop_cmds,
          kg_mgr_cmd_if.pipe  mgr
);

  // Start scheduling, in samples. A lane takes a START at least LOAD_WAIT cycles before its apply
  // slot and loads its code fetch at most once per 384 cycles. LOAD_WAIT covers the 142-cycle worst
  // refill of a newly loaded code with seven clients on the store.
  localparam int LOAD_WAIT = 144;
  localparam int MIN_START_LEAD = (LOAD_WAIT + 2 * CYCLES_PER_SAMPLE - 1) / CYCLES_PER_SAMPLE;
  localparam int FETCH_SAMPLES = MIN_START_LEAD + 4;
  localparam int LOAD_SAMPLES = (384 + 2 * CYCLES_PER_SAMPLE - 1) / CYCLES_PER_SAMPLE;
  localparam int PIPE_SAMPLES = (32 + CYCLES_PER_SAMPLE - 1) / CYCLES_PER_SAMPLE + 1;
  localparam int STOP_LEAD = 2;
  localparam int MOVE_MIN_AHEAD = 64;
  localparam int DELTA_W = 24;
  // A MOVE holds the lane's command register until it applies, so its lead is kept short
  localparam int MOVE_AHEAD_W = 8;
  localparam int MOVE_HIGH_W = SAMPLE_N_W - MOVE_AHEAD_W;
  localparam int MAX_IN_FLIGHT = 4;
  localparam int LEVEL_W = $clog2(MAX_IN_FLIGHT + 1);
  localparam int INDEX_W = $clog2(NUM_CHANNELS);
  localparam int INDEX_SPAN = 1 << INDEX_W;
  localparam int LANE_SPAN = 1 << LANE_W;

  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [1:0] {
    SOURCE_HOST,
    SOURCE_RELEASE,
    SOURCE_HANDOFF,
    SOURCE_PREDICT
  } source_e;

  typedef struct packed {
    mgr_action_e                   action;
    channel_t                      channel;
    gen_t                          gen;
    logic [ANTENNA_W-1:0]          antenna;
    sample_n_t                     apply_sample;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic [CODE_RATE_W-1:0]        code_rate;
    logic                          phase_ok;
    primary_code_t                 data_code;
    primary_code_t                 pilot_code;
    secondary_code_t               sec_code;
    logic [SPACING_W-1:0]          code_spacing;
    logic [SPACING_W-1:0]          subc_spacing;
    loop_cfg_t                     cfg;
  } side_t;

  typedef struct packed {
    lane_t     lane;
    slot_t     slot;
    gen_t      gen;
    sample_n_t apply_sample;
    lane_cmd_t payload;
  } lane_item_t;

  // Read the channel state through copies padded to the index range, so no read passes the end
  gen_t [INDEX_SPAN-1:0] gen_read;
  logic [INDEX_SPAN-1:0] active_read;
  logic [INDEX_SPAN-1:0] antenna_read;

  assign gen_read = (INDEX_SPAN * GEN_W)'(mgr.gen);
  assign active_read = INDEX_SPAN'(mgr.active);
  assign antenna_read = INDEX_SPAN'(mgr.antenna);

  // Credits for commands in flight
  logic s0_valid;
  logic [LEVEL_W-1:0] pipe_count;
  logic [LEVEL_W-1:0] lane_level;
  logic [LEVEL_W-1:0] loop_level;
  logic [LEVEL_W-1:0] queue_level;
  logic credit_ok;
  logic admit_release;
  logic handoff_admit;
  logic predict_admit;
  logic admit_host;
  logic admit;
  logic handoff_out_valid;

  assign queue_level = (lane_level > loop_level) ? lane_level : loop_level;
  assign credit_ok = mgr.enable && !s0_valid && (int'(pipe_count) + int'(queue_level) < MAX_IN_FLIGHT);
  assign admit_release = credit_ok && mgr.release_any;
  assign handoff_admit = credit_ok && !mgr.release_any && mgr.handoff_request;
  assign predict_admit = credit_ok && !mgr.release_any && !mgr.handoff_request && mgr.predict_request;
  assign admit_host = credit_ok && !mgr.release_any && !mgr.handoff_request && !mgr.predict_request && host_cmds.valid;
  assign admit = admit_release || handoff_admit || predict_admit || admit_host;
  assign host_cmds.ready = credit_ok && !mgr.release_any && !mgr.handoff_request && !mgr.predict_request;

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_count <= '0;
    else pipe_count <= pipe_count + LEVEL_W'(admit) - LEVEL_W'(handoff_out_valid);
  end

  // Stage 0: take a command
  host_cmd_t s0_cmd;
  source_e s0_source;
  logic s0_reacq;
  logic s0_no_channel;
  gen_t s0_expect_gen;
  sample_n_t s0_now;
  logic [MOVE_HIGH_W-1:0] s0_now_high_next;
  sample_n_t s0_earliest;

  always_ff @(posedge clk) begin
    if (!rst_n) s0_valid <= 1'b0;
    else s0_valid <= admit;
  end

  always_ff @(posedge clk) begin
    s0_reacq <= 1'b0;
    s0_no_channel <= 1'b0;
    s0_expect_gen <= '0;
    if (admit_release) begin
      s0_cmd <= '0;
      s0_cmd.op <= HOST_CMD_RELEASE;
      s0_cmd.channel <= mgr.release_channel;
      s0_source <= SOURCE_RELEASE;
      s0_expect_gen <= gen_read[index_t'(mgr.release_channel)];
    end else if (mgr.handoff_request) begin
      s0_cmd <= mgr.handoff_cmd;
      s0_source <= SOURCE_HANDOFF;
      s0_reacq <= mgr.handoff_reacq;
      s0_no_channel <= mgr.handoff_no_channel;
      s0_expect_gen <= mgr.handoff_gen;
    end else if (mgr.predict_request) begin
      s0_cmd <= '0;
      s0_cmd.op <= HOST_CMD_NOP;
      s0_cmd.channel <= mgr.predict_channel;
      s0_cmd.ref_sample <= mgr.predict_epoch;
      s0_cmd.carr_rate <= mgr.predict_carr_rate;
      s0_source <= SOURCE_PREDICT;
      s0_expect_gen <= mgr.predict_gen;
    end else begin
      s0_cmd <= host_cmds.data;
      s0_source <= SOURCE_HOST;
    end
    s0_now <= slot.sample_n;
    s0_now_high_next <= slot.sample_n[SAMPLE_N_W-1:MOVE_AHEAD_W] + 1'b1;
    s0_earliest <= slot.sample_n + SAMPLE_N_W'(PIPE_SAMPLES);
  end

  // Stage 1: book the lane port. The booking for one command is written back a cycle after the
  // next stage reads it, so commands are admitted at most every other cycle.
  logic s1_valid;
  host_cmd_t s1_cmd;
  source_e s1_source;
  logic s1_reacq;
  logic s1_no_channel;
  gen_t s1_expect_gen;
  logic s1_move_in_window;
  logic s1_move_after_port;
  sample_n_t s1_port;
  sample_n_t s1_start_accept;
  sample_n_t s1_base;
  sample_n_t s1_lead;
  sample_n_t s1_ref_early;
  lane_t s1_lane;
  sample_n_t sched_free;
  sample_n_t [LANE_SPAN-1:0] lane_free;
  lane_t s0_lane;
  sample_n_t s0_port;
  sample_n_t s0_start_accept;
  sample_n_t s0_lead;

  // Compare the three candidates side by side rather than in a chain. Each compare takes the sign
  // of a 48-bit difference, so that a booking keeps its order across the counter's wrap.
  sample_n_t s0_lane_free;
  sample_n_t s0_early_to_port;
  sample_n_t s0_early_to_lane;
  sample_n_t s0_port_to_lane;
  logic s0_port_late;
  logic s0_lane_late;

  assign s0_lane = lane_t'(s0_cmd.channel >> SLOT_W);
  assign s0_lane_free = lane_free[s0_lane];
  assign s0_early_to_port = s0_earliest - sched_free;
  assign s0_early_to_lane = s0_earliest - s0_lane_free;
  assign s0_port_to_lane = sched_free - s0_lane_free;
  assign s0_port_late = s0_early_to_port[SAMPLE_N_W-1];
  assign s0_lane_late = s0_early_to_lane[SAMPLE_N_W-1] && s0_port_to_lane[SAMPLE_N_W-1];
  assign s0_port = s0_port_late ? sched_free : s0_earliest;
  assign s0_start_accept = s0_lane_late ? s0_lane_free : s0_port;

  // Refresh one lane booking per cycle in turn
  lane_t refresh_lane;
  sample_n_t refresh_early_to_lane;
  logic refresh_lane_past;

  assign refresh_early_to_lane = s0_earliest - lane_free[refresh_lane];
  assign refresh_lane_past = !refresh_early_to_lane[SAMPLE_N_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) refresh_lane <= '0;
    else refresh_lane <= refresh_lane + 1'b1;
  end

  // Check the move window with no 48-bit subtraction, as its carry chain came close to the clock.
  // The borrow of the low byte picks the high part that move_sample must equal, n's own or the
  // one above it, which stage 0 forms.
  logic [MOVE_AHEAD_W:0] s0_move_low;
  logic [MOVE_HIGH_W-1:0] s0_move_high;
  logic [MOVE_HIGH_W-1:0] s0_move_high_want;
  logic s0_move_in_window;
  logic s0_move_after_port;

  assign s0_move_low = {1'b0, s0_cmd.move_sample[MOVE_AHEAD_W-1:0]} - {1'b0, s0_now[MOVE_AHEAD_W-1:0]};
  assign s0_move_high = s0_cmd.move_sample[SAMPLE_N_W-1:MOVE_AHEAD_W];
  assign s0_move_high_want = s0_move_low[MOVE_AHEAD_W] ? s0_now_high_next : s0_now[SAMPLE_N_W-1:MOVE_AHEAD_W];
  assign s0_move_in_window = (s0_move_high == s0_move_high_want) &&
      (s0_move_low[MOVE_AHEAD_W-1:0] >= MOVE_AHEAD_W'(MOVE_MIN_AHEAD));
  // Compare the move with both parts of the port, which is the later of them
  sample_n_t s0_port_to_move;
  sample_n_t s0_early_to_move;

  assign s0_port_to_move = sched_free - s0_cmd.move_sample;
  assign s0_early_to_move = s0_earliest - s0_cmd.move_sample;
  assign s0_move_after_port = s0_port_to_move[SAMPLE_N_W-1] && s0_early_to_move[SAMPLE_N_W-1];

  always_comb begin
    case (s0_cmd.op)
      HOST_CMD_START: s0_lead = SAMPLE_N_W'(FETCH_SAMPLES);
      HOST_CMD_STOP, HOST_CMD_RELEASE: s0_lead = SAMPLE_N_W'(STOP_LEAD);
      HOST_CMD_MOVE, HOST_CMD_LOOP: s0_lead = '0;
      default: s0_lead = SAMPLE_N_W'(MGR_PREDICT_AHEAD);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= s0_valid;
  end

  always_ff @(posedge clk) begin
    s1_cmd <= s0_cmd;
    s1_source <= s0_source;
    s1_reacq <= s0_reacq;
    s1_no_channel <= s0_no_channel;
    s1_expect_gen <= s0_expect_gen;
    s1_port <= s0_port;
    s1_move_in_window <= s0_move_in_window;
    s1_move_after_port <= s0_move_after_port;
    s1_start_accept <= s0_start_accept;
    s1_lane <= s0_lane;
    s1_lead <= s0_lead;
    s1_ref_early <= s0_cmd.ref_sample - s0_lead;
    case (s0_cmd.op)
      HOST_CMD_START: s1_base <= s0_start_accept;
      HOST_CMD_STOP, HOST_CMD_RELEASE: s1_base <= s0_port;
      HOST_CMD_MOVE, HOST_CMD_LOOP: s1_base <= s0_cmd.move_sample;
      default: s1_base <= s0_now;
    endcase
  end

  // Every lane command is booked, accepted or not, so the bound only grows. A MOVE outside its
  // window is left unbooked, so that a far move_sample cannot hold the port.
  sample_n_t s1_port_to_move;

  assign s1_port_to_move = s1_cmd.move_sample - s1_port;

  // Load the bookings from n in the first cycle after reset, with no refresh. The front end clears
  // n at the reset edge, and stage 0 still holds e from before it then.
  logic booking_load;

  always_ff @(posedge clk) begin
    if (!rst_n) booking_load <= 1'b1;
    else booking_load <= 1'b0;
  end

  // The bookings start at n and follow e once it has passed them. A booking left alone for 2^47
  // samples would otherwise look ahead of n again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_free <= '0;
      lane_free  <= '0;
    end else if (booking_load) begin
      sched_free <= slot.sample_n;
      lane_free  <= {LANE_SPAN{slot.sample_n}};
    end else begin
      sched_free <= s0_port;
      if (refresh_lane_past) lane_free[refresh_lane] <= s0_earliest;
      if (s1_valid) begin
        case (s1_cmd.op)
          HOST_CMD_START: begin
            sched_free <= s1_start_accept + SAMPLE_N_W'(FETCH_SAMPLES + 1);
            lane_free[s1_lane] <= s1_start_accept + SAMPLE_N_W'(LOAD_SAMPLES);
          end
          HOST_CMD_STOP, HOST_CMD_RELEASE: sched_free <= s1_port + SAMPLE_N_W'(STOP_LEAD + 1);
          HOST_CMD_MOVE: begin
            if (s1_move_in_window && !s1_port_to_move[SAMPLE_N_W-1]) sched_free <= s1_cmd.move_sample + 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Stage 2: offsets and range checks
  logic s2_valid;
  host_cmd_t s2_cmd;
  source_e s2_source;
  logic s2_reacq;
  logic s2_no_channel;
  gen_t s2_expect_gen;
  sample_n_t s2_apply;
  logic s2_delta_ok;
  logic [DELTA_W:0] s2_delta;
  logic s2_ref_ok;
  logic s2_move_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  // The offset is subtracted in halves that are joined by their flags, as one 48-bit chain missed the clock
  always_ff @(posedge clk) begin
    logic [DELTA_W:0] delta_low;
    logic [SAMPLE_N_W-DELTA_W-1:0] delta_high;
    logic high_zero;
    logic high_ones;
    delta_low  = {1'b0, s1_base[DELTA_W-1:0]} - {1'b0, s1_ref_early[DELTA_W-1:0]};
    delta_high = s1_base[SAMPLE_N_W-1:DELTA_W] - s1_ref_early[SAMPLE_N_W-1:DELTA_W];
    if (delta_low[DELTA_W]) begin
      high_zero = (delta_high == (SAMPLE_N_W - DELTA_W)'(1));
      high_ones = (delta_high == '0);
    end else begin
      high_zero = (delta_high == '0);
      high_ones = (delta_high == '1);
    end
    s2_cmd <= s1_cmd;
    s2_source <= s1_source;
    s2_reacq <= s1_reacq;
    s2_no_channel <= s1_no_channel;
    s2_expect_gen <= s1_expect_gen;
    s2_apply <= s1_base + s1_lead;
    s2_delta <= {delta_high[0] ^ delta_low[DELTA_W], delta_low[DELTA_W-1:0]};
    s2_delta_ok <= high_zero || (high_ones && (delta_low[DELTA_W-1:0] != '0));
    s2_ref_ok <= (s1_cmd.ref_chip < CHIP_IDX_W'(PRIMARY_LEN)) && (s1_cmd.ref_sec_idx < SEC_IDX_W'(SECONDARY_LEN));
    s2_move_ok <= s1_move_in_window && s1_move_after_port;
  end

  // Decide against the channel state
  logic channel_ok;
  logic decide_accept;
  logic decide_error;
  logic decide_new_gen;
  logic decide_event;
  mgr_event_e decide_event_kind;
  mgr_action_e decide_action;
  gen_t decide_gen;
  logic [ANTENNA_W-1:0] decide_antenna;
  channel_t decide_channel;
  index_t decide_index;

  assign decide_channel = s2_cmd.channel;
  assign decide_index = index_t'(decide_channel);
  assign channel_ok = int'(decide_channel) < NUM_CHANNELS;

  always_comb begin
    logic chan_active;
    logic chan_antenna;
    gen_t chan_gen;
    chan_active = channel_ok ? active_read[decide_index] : 1'b0;
    chan_antenna = channel_ok ? antenna_read[decide_index] : 1'b0;
    chan_gen = channel_ok ? gen_read[decide_index] : '0;
    decide_accept = 1'b0;
    decide_error = 1'b0;
    decide_new_gen = 1'b0;
    decide_event = 1'b0;
    decide_event_kind = MGR_EVENT_STARTED;
    decide_action = ACTION_NONE;
    decide_gen = chan_gen;
    decide_antenna = chan_antenna;
    if (s2_valid) begin
      case (s2_source)
        SOURCE_PREDICT: begin
          decide_accept = 1'b1;
          decide_action = ACTION_PREDICT;
          decide_gen = s2_expect_gen;
        end
        SOURCE_HANDOFF: begin
          if (s2_reacq) decide_accept = channel_ok && s2_delta_ok && (chan_gen == s2_expect_gen);
          else decide_accept = channel_ok && s2_delta_ok && !s2_no_channel && !chan_active;
          decide_action = ACTION_START;
          decide_antenna = s2_cmd.antenna;
          decide_new_gen = 1'b1;
          decide_event = decide_accept || !s2_reacq;
          decide_event_kind = decide_accept ? MGR_EVENT_STARTED : MGR_EVENT_NO_CHANNEL;
        end
        SOURCE_RELEASE: begin
          decide_accept = channel_ok && (chan_gen == s2_expect_gen);
          decide_action = ACTION_STOP;
          decide_new_gen = 1'b1;
          decide_event = decide_accept;
          decide_event_kind = MGR_EVENT_RELEASED;
        end
        default: begin
          case (s2_cmd.op)
            HOST_CMD_NOP: ;
            HOST_CMD_START: begin
              decide_accept = channel_ok && !chan_active && (int'(s2_cmd.antenna) < NUM_ANTENNAS) && s2_ref_ok &&
                  s2_delta_ok;
              decide_action = ACTION_START;
              decide_antenna = s2_cmd.antenna;
              decide_new_gen = 1'b1;
            end
            HOST_CMD_STOP, HOST_CMD_RELEASE: begin
              decide_accept  = channel_ok;
              decide_action  = ACTION_STOP;
              decide_new_gen = 1'b1;
            end
            HOST_CMD_MOVE: begin
              decide_accept  = (NUM_ANTENNAS > 1) && channel_ok && chan_active && s2_move_ok;
              decide_action  = ACTION_MOVE;
              decide_antenna = ~chan_antenna;
            end
            HOST_CMD_LOOP: begin
              decide_accept = channel_ok && chan_active;
              decide_action = s2_cmd.rates ? ACTION_RATES : ACTION_SETTINGS;
            end
            default: ;
          endcase
          if (s2_cmd.op != HOST_CMD_NOP && !decide_accept) decide_error = 1'b1;
        end
      endcase
      if (!decide_accept) begin
        decide_action  = ACTION_NONE;
        decide_new_gen = 1'b0;
      end
      if (decide_new_gen) decide_gen = chan_gen + 1'b1;
    end
  end

  // Handoff arithmetic and pass-through fields
  side_t decide_side;
  side_t exit_side;
  // Queue flags are checked by the bound checker, because credits keep every queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic side_push_ready;
  logic side_pop_valid;
  logic [LEVEL_W-1:0] side_level;
  logic lane_push_ready;
  logic loop_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CODE_RATE_W-1:0] handoff_code_rate;
  logic [CHIP_IDX_W-1:0] handoff_chip;
  logic [CODE_FRAC_W-1:0] handoff_frac;
  logic [MS_IDX_W-1:0] handoff_ms;
  logic [SEC_IDX_W-1:0] handoff_sec;

  always_comb begin
    decide_side = '0;
    decide_side.action = decide_action;
    decide_side.channel = decide_channel;
    decide_side.gen = decide_gen;
    decide_side.antenna = decide_antenna;
    decide_side.apply_sample = s2_apply;
    decide_side.carr_rate = s2_cmd.carr_rate;
    decide_side.code_rate = s2_cmd.ref_code_frac;
    decide_side.phase_ok = s2_delta_ok;
    decide_side.data_code = s2_cmd.data_code;
    decide_side.pilot_code = s2_cmd.pilot_code;
    decide_side.sec_code = s2_cmd.sec_code;
    decide_side.code_spacing = s2_cmd.code_spacing;
    decide_side.subc_spacing = s2_cmd.subc_spacing;
    decide_side.cfg = s2_cmd.loop_cfg;
  end

  kg_sync_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(MAX_IN_FLIGHT)
  ) u_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_valid),
      .push_ready(side_push_ready),
      .push_data (decide_side),
      .pop_valid (side_pop_valid),
      .pop_ready (handoff_out_valid),
      .pop_data  (exit_side),
      .level     (side_level)
  );

  kg_mgr_handoff u_handoff (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (s2_valid),
      .in_carr_rate (s2_cmd.carr_rate),
      .in_delta     (s2_delta),
      .in_ref_chip  (s2_cmd.ref_chip),
      .in_ref_frac  (s2_cmd.ref_code_frac),
      .in_ref_sec   (s2_cmd.ref_sec_idx),
      .out_valid    (handoff_out_valid),
      .out_code_rate(handoff_code_rate),
      .out_chip     (handoff_chip),
      .out_frac     (handoff_frac),
      .out_ms       (handoff_ms),
      .out_sec      (handoff_sec)
  );

  // Build the outputs
  lane_item_t lane_item;
  loop_cmd_t loop_item;
  logic lane_push;
  logic loop_push;
  lane_item_t lane_head;

  always_comb begin
    lane_item = '0;
    lane_item.lane = lane_t'(exit_side.channel >> SLOT_W);
    lane_item.slot = exit_side.channel[SLOT_W-1:0];
    lane_item.gen = exit_side.gen;
    lane_item.apply_sample = exit_side.apply_sample;
    lane_item.payload.antenna = exit_side.antenna;
    case (exit_side.action)
      ACTION_START: begin
        lane_item.payload.op = CMD_START;
        lane_item.payload.nco.carr_rate = exit_side.carr_rate;
        lane_item.payload.nco.code_frac = handoff_frac;
        lane_item.payload.nco.chip_idx = handoff_chip;
        lane_item.payload.nco.ms_idx = handoff_ms;
        lane_item.payload.nco.sec_idx = handoff_sec;
        lane_item.payload.nco.code_rate = handoff_code_rate;
        lane_item.payload.data_code = exit_side.data_code;
        lane_item.payload.pilot_code = exit_side.pilot_code;
        lane_item.payload.sec_code = exit_side.sec_code;
        lane_item.payload.code_spacing = exit_side.code_spacing;
        lane_item.payload.subc_spacing = exit_side.subc_spacing;
        lane_item.payload.sub_dump = 1'b1;
      end
      ACTION_STOP: lane_item.payload.op = CMD_STOP;
      ACTION_MOVE: lane_item.payload.op = CMD_MOVE;
      default: lane_item.payload.op = CMD_NONE;
    endcase
  end

  always_comb begin
    loop_item = '0;
    loop_item.channel = exit_side.channel;
    loop_item.gen = exit_side.gen;
    case (exit_side.action)
      ACTION_START: begin
        loop_item.kind = LOOP_ITEM_INIT;
        loop_item.start_sample = exit_side.apply_sample;
        loop_item.antenna = exit_side.antenna;
        loop_item.carr_rate = exit_side.carr_rate;
        loop_item.code_rate = handoff_code_rate;
        loop_item.sec_code = exit_side.sec_code;
        loop_item.cfg = exit_side.cfg;
      end
      ACTION_STOP: begin
        loop_item.kind = LOOP_ITEM_STOP;
        loop_item.start_sample = exit_side.apply_sample;
        loop_item.antenna = exit_side.antenna;
      end
      ACTION_SETTINGS: begin
        loop_item.kind = LOOP_ITEM_SETTINGS;
        loop_item.cfg  = exit_side.cfg;
      end
      ACTION_RATES: begin
        loop_item.kind = LOOP_ITEM_RATES;
        loop_item.start_sample = exit_side.apply_sample;
        loop_item.carr_rate = exit_side.carr_rate;
        loop_item.code_rate = exit_side.code_rate;
        loop_item.cfg = exit_side.cfg;
      end
      default: ;
    endcase
  end

  assign lane_push = handoff_out_valid && (exit_side.action inside {ACTION_START, ACTION_STOP, ACTION_MOVE});
  assign loop_push = handoff_out_valid &&
      (exit_side.action inside {ACTION_START, ACTION_STOP, ACTION_SETTINGS, ACTION_RATES});

  kg_sync_fifo #(
      .WIDTH($bits(lane_item_t)),
      .DEPTH(MAX_IN_FLIGHT)
  ) u_lane_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lane_push),
      .push_ready(lane_push_ready),
      .push_data (lane_item),
      .pop_valid (lane_cmd.valid),
      .pop_ready (lane_cmd.ready),
      .pop_data  (lane_head),
      .level     (lane_level)
  );

  assign lane_cmd.lane = lane_head.lane;
  assign lane_cmd.slot = lane_head.slot;
  assign lane_cmd.gen = lane_head.gen;
  assign lane_cmd.apply_sample = lane_head.apply_sample;
  assign lane_cmd.payload = lane_head.payload;

  kg_sync_fifo #(
      .WIDTH($bits(loop_cmd_t)),
      .DEPTH(MAX_IN_FLIGHT)
  ) u_loop_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(loop_push),
      .push_ready(loop_push_ready),
      .push_data (loop_item),
      .pop_valid (loop_cmds.valid),
      .pop_ready (loop_cmds.ready),
      .pop_data  (loop_cmds.data),
      .level     (loop_level)
  );

  // Report to the manager
  assign mgr.admit_release = admit_release;
  assign mgr.handoff_admit = handoff_admit;
  assign mgr.predict_admit = predict_admit;
  assign mgr.decide_accept = decide_accept;
  assign mgr.decide_error = decide_error;
  assign mgr.decide_new_gen = decide_new_gen;
  assign mgr.decide_event = decide_event;
  assign mgr.decide_event_kind = decide_event_kind;
  assign mgr.decide_action = decide_action;
  assign mgr.decide_gen = decide_gen;
  assign mgr.decide_antenna = decide_antenna;
  assign mgr.decide_cmd = s2_cmd;

  assign mgr.done_valid = handoff_out_valid && exit_side.action == ACTION_PREDICT;
  assign mgr.done_channel = exit_side.channel;
  assign mgr.done_gen = exit_side.gen;
  assign mgr.done_phase_ok = exit_side.phase_ok;
  assign mgr.done_chip = handoff_chip;
  assign mgr.done_quarter = handoff_frac[CODE_FRAC_W-1-:2];

  assign mgr.busy = (pipe_count != '0) || (lane_level != '0) || (loop_level != '0);

endmodule
