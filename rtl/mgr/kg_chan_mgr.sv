// Channel manager

module kg_chan_mgr
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           kg_slot_if.sink     slot,
           kg_stream_if.sink   host_cmds,
           kg_update_if.source lane_cmd,
           kg_stream_if.source loop_cmds,
           kg_stream_if.sink   loss_events,
    output mgr_status_t        status,
    output logic               cmd_error_event
);

  // Eight STARTs to one lane need 3,072 cycles of code-fetch loads, so the margin covers that burst
  localparam int START_MARGIN = 512;
  localparam int MOVE_MIN_AHEAD = 64;
  localparam int DELTA_W = 24;
  // A MOVE holds the lane's command register until it applies, and commands queued behind a
  // command for that channel wait, so its lead is kept short enough for the lane to correct them.
  localparam int MOVE_AHEAD_W = 8;
  localparam int MAX_IN_FLIGHT = 4;
  localparam int LEVEL_W = $clog2(MAX_IN_FLIGHT + 1);
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int INDEX_W = $clog2(NUM_CHANNELS);

  localparam int INDEX_SPAN = 1 << INDEX_W;

  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [2:0] {
    ACTION_NONE,
    ACTION_START,
    ACTION_STOP,
    ACTION_MOVE,
    ACTION_SETTINGS
  } action_e;

  typedef struct packed {
    action_e                       action;
    channel_t                      channel;
    gen_t                          gen;
    logic [ANTENNA_W-1:0]          antenna;
    sample_n_t                     apply_sample;
    logic signed [CARR_RATE_W-1:0] carr_rate;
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

  // Port enable
  logic port_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) port_enable <= 1'b0;
    else port_enable <= 1'b1;
  end

  // Channel state
  gen_t [NUM_CHANNELS-1:0] gen;
  logic [NUM_CHANNELS-1:0] active;
  logic [NUM_CHANNELS-1:0] allocated;
  logic [NUM_CHANNELS-1:0] antenna;
  logic [NUM_CHANNELS-1:0] reacquire;
  logic [NUM_CHANNELS-1:0] reacq_pending;
  logic [NUM_CHANNELS-1:0] release_pending;

  // Read through copies padded to the index range, so no read passes the end
  gen_t [  INDEX_SPAN-1:0] gen_read;
  logic [  INDEX_SPAN-1:0] active_read;
  logic [  INDEX_SPAN-1:0] antenna_read;
  logic [  INDEX_SPAN-1:0] reacquire_read;

  assign gen_read = (INDEX_SPAN * GEN_W)'(gen);
  assign active_read = INDEX_SPAN'(active);
  assign antenna_read = INDEX_SPAN'(antenna);
  assign reacquire_read = INDEX_SPAN'(reacquire);

  // Release requests, lowest channel first
  logic release_any;
  channel_t release_channel;
  // The free pick waits for the acquisition results, which will assign channels from it
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_any;
  channel_t free_channel;
  /* verilator lint_on UNUSEDSIGNAL */

  kg_mgr_first_set #(
      .WIDTH(NUM_CHANNELS)
  ) u_release_pick (
      .bits (release_pending),
      .found(release_any),
      .index(release_channel)
  );

  // Lowest free channel for automatic assignment
  kg_mgr_first_set #(
      .WIDTH(NUM_CHANNELS)
  ) u_free_pick (
      .bits (~allocated),
      .found(free_any),
      .index(free_channel)
  );

  // Credits for commands in flight
  logic [LEVEL_W-1:0] pipe_count;
  logic [LEVEL_W-1:0] lane_level;
  logic [LEVEL_W-1:0] loop_level;
  logic [LEVEL_W-1:0] queue_level;
  logic credit_ok;
  logic admit_release;
  logic admit_host;
  logic admit;
  logic handoff_out_valid;

  assign queue_level = (lane_level > loop_level) ? lane_level : loop_level;
  assign credit_ok = port_enable && (int'(pipe_count) + int'(queue_level) < MAX_IN_FLIGHT);
  assign admit_release = credit_ok && release_any;
  assign admit_host = credit_ok && !release_any && host_cmds.valid;
  assign admit = admit_release || admit_host;
  assign host_cmds.ready = credit_ok && !release_any;

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_count <= '0;
    else pipe_count <= pipe_count + LEVEL_W'(admit) - LEVEL_W'(handoff_out_valid);
  end

  // Stage 0: take a command
  logic s0_valid;
  host_cmd_t s0_cmd;
  logic s0_internal;
  gen_t s0_expect_gen;
  sample_n_t s0_now;
  sample_n_t s0_start;

  always_ff @(posedge clk) begin
    if (!rst_n) s0_valid <= 1'b0;
    else s0_valid <= admit;
  end

  always_ff @(posedge clk) begin
    if (admit_release) begin
      s0_cmd <= '0;
      s0_cmd.op <= HOST_CMD_RELEASE;
      s0_cmd.channel <= release_channel;
      s0_internal <= 1'b1;
      s0_expect_gen <= gen_read[index_t'(release_channel)];
    end else begin
      s0_cmd <= host_cmds.data;
      s0_internal <= 1'b0;
      s0_expect_gen <= '0;
    end
    s0_now   <= slot.sample_n;
    s0_start <= slot.sample_n + SAMPLE_N_W'(START_MARGIN);
  end

  // Stage 1: start sample and range checks
  logic s1_valid;
  // The reference sample is used up in stage 0 and the millisecond index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  host_cmd_t s1_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s1_internal;
  gen_t s1_expect_gen;
  sample_n_t s1_start;
  logic s1_delta_ok;
  logic [DELTA_W:0] s1_delta;
  logic s1_ref_ok;
  logic s1_move_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= s0_valid;
  end

  always_ff @(posedge clk) begin
    sample_n_t delta;
    sample_n_t ahead;
    delta = s0_start - s0_cmd.ref_sample;
    ahead = s0_cmd.move_sample - s0_now;
    s1_cmd <= s0_cmd;
    s1_internal <= s0_internal;
    s1_expect_gen <= s0_expect_gen;
    s1_start <= s0_start;
    s1_delta <= delta[DELTA_W:0];
    s1_delta_ok <= (delta[SAMPLE_N_W-1:DELTA_W] == '0) ||
        ((delta[SAMPLE_N_W-1:DELTA_W] == '1) && (delta[DELTA_W-1:0] != '0));
    s1_ref_ok <= (s0_cmd.ref_chip < CHIP_IDX_W'(PRIMARY_LEN)) && (s0_cmd.ref_sec_idx < SEC_IDX_W'(SECONDARY_LEN));
    s1_move_ok <= (ahead[SAMPLE_N_W-1:MOVE_AHEAD_W] == '0) && (ahead >= SAMPLE_N_W'(MOVE_MIN_AHEAD));
  end

  // Stage 2: decide against the channel state
  logic channel_ok;
  logic decide_accept;
  logic decide_error;
  logic decide_new_gen;
  action_e decide_action;
  gen_t decide_gen;
  logic [ANTENNA_W-1:0] decide_antenna;
  channel_t decide_channel;

  logic [INDEX_W-1:0] decide_index;

  assign decide_channel = s1_cmd.channel;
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
    decide_action = ACTION_NONE;
    decide_gen = chan_gen;
    decide_antenna = chan_antenna;
    if (s1_valid) begin
      case (s1_cmd.op)
        HOST_CMD_NOP: ;
        HOST_CMD_START: begin
          decide_accept = channel_ok && !chan_active && (int'(s1_cmd.antenna) < NUM_ANTENNAS) && s1_ref_ok &&
              s1_delta_ok;
          decide_action = ACTION_START;
          decide_antenna = s1_cmd.antenna;
          decide_new_gen = 1'b1;
        end
        HOST_CMD_STOP, HOST_CMD_RELEASE: begin
          decide_accept  = channel_ok && (!s1_internal || chan_gen == s1_expect_gen);
          decide_action  = ACTION_STOP;
          decide_new_gen = 1'b1;
        end
        HOST_CMD_MOVE: begin
          decide_accept  = (NUM_ANTENNAS > 1) && channel_ok && chan_active && s1_move_ok;
          decide_action  = ACTION_MOVE;
          decide_antenna = ~chan_antenna;
        end
        HOST_CMD_LOOP: begin
          decide_accept = channel_ok && chan_active;
          decide_action = ACTION_SETTINGS;
        end
        default: ;
      endcase
      if (s1_cmd.op != HOST_CMD_NOP && !decide_accept && !s1_internal) decide_error = 1'b1;
      if (!decide_accept) begin
        decide_action  = ACTION_NONE;
        decide_new_gen = 1'b0;
      end
      if (decide_new_gen) decide_gen = chan_gen + 1'b1;
    end
  end

  // Loss of lock
  logic loss_valid;
  loss_event_t loss_event;
  logic loss_current;
  index_t loss_index;

  assign loss_index = index_t'(loss_event.channel);

  assign loss_events.ready = port_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) loss_valid <= 1'b0;
    else loss_valid <= loss_events.valid && loss_events.ready;
  end

  always_ff @(posedge clk) begin
    if (loss_events.valid && loss_events.ready) loss_event <= loss_events.data;
  end

  assign loss_current = loss_valid && (int'(loss_event.channel) < NUM_CHANNELS) &&
      active_read[loss_index] && (gen_read[loss_index] == loss_event.gen) &&
      !(decide_new_gen && decide_channel == loss_event.channel);

  // Update channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen <= '0;
      active <= '0;
      allocated <= '0;
      antenna <= '0;
      reacquire <= '0;
      reacq_pending <= '0;
      release_pending <= '0;
    end else begin
      if (admit_release) release_pending[index_t'(release_channel)] <= 1'b0;
      if (loss_current) begin
        if (reacquire_read[loss_index]) reacq_pending[loss_index] <= 1'b1;
        else release_pending[loss_index] <= 1'b1;
      end
      if (decide_accept && channel_ok) begin
        gen[decide_index] <= decide_gen;
        antenna[decide_index] <= decide_antenna;
        case (decide_action)
          ACTION_START: begin
            active[decide_index] <= 1'b1;
            allocated[decide_index] <= 1'b1;
            reacquire[decide_index] <= s1_cmd.loop_cfg.reacquire;
          end
          ACTION_STOP: begin
            active[decide_index] <= 1'b0;
            if (s1_cmd.op == HOST_CMD_RELEASE) allocated[decide_index] <= 1'b0;
          end
          ACTION_SETTINGS: reacquire[decide_index] <= s1_cmd.loop_cfg.reacquire;
          default: ;
        endcase
        if (decide_new_gen) begin
          reacq_pending[decide_index]   <= 1'b0;
          release_pending[decide_index] <= 1'b0;
        end
      end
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
    decide_side.apply_sample = (decide_action == ACTION_MOVE) ? s1_cmd.move_sample : s1_start;
    decide_side.carr_rate = s1_cmd.carr_rate;
    decide_side.data_code = s1_cmd.data_code;
    decide_side.pilot_code = s1_cmd.pilot_code;
    decide_side.sec_code = s1_cmd.sec_code;
    decide_side.code_spacing = s1_cmd.code_spacing;
    decide_side.subc_spacing = s1_cmd.subc_spacing;
    decide_side.cfg = s1_cmd.loop_cfg;
  end

  kg_sync_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(MAX_IN_FLIGHT)
  ) u_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_valid),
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
      .in_valid     (s1_valid),
      .in_carr_rate (s1_cmd.carr_rate),
      .in_delta     (s1_delta),
      .in_ref_chip  (s1_cmd.ref_chip),
      .in_ref_frac  (s1_cmd.ref_code_frac),
      .in_ref_sec   (s1_cmd.ref_sec_idx),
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
      default: ;
    endcase
  end

  assign lane_push = handoff_out_valid && (exit_side.action inside {ACTION_START, ACTION_STOP, ACTION_MOVE});
  assign loop_push = handoff_out_valid && (exit_side.action inside {ACTION_START, ACTION_STOP, ACTION_SETTINGS});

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

  // Status and errors
  logic [COUNT_W-1:0] error_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_count <= '0;
      cmd_error_event <= 1'b0;
      status <= '0;
    end else begin
      cmd_error_event <= decide_error;
      if (decide_error && error_count != COUNT_W'(COUNT_MAX)) error_count <= error_count + 1'b1;
      status.active <= MAX_CHANNELS'(active);
      status.reacq_pending <= MAX_CHANNELS'(reacq_pending);
      status.cmd_error_count <= error_count;
      status.cmd_busy <= (pipe_count != '0) || (lane_level != '0) || (loop_level != '0);
    end
  end

endmodule
