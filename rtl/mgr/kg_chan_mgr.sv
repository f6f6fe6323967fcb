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
           kg_stream_if.sink   host_jobs,
           kg_update_if.source lane_cmd,
           kg_stream_if.source loop_cmds,
           kg_stream_if.sink   loss_events,
           kg_stream_if.source acq_jobs,
    output acq_hint_t          acq_hint,
    input  acq_banks_t         acq_banks,
           kg_stream_if.sink   acq_results,
    input  handoff_cfg_t       handoff_cfg,
    input  reacq_cfg_t         reacq_cfg,
    input  logic               event_pop,
    output mgr_status_t        status,
    output logic               cmd_error_event,
    output logic               job_refused_event,
    output logic               mgr_event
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
  localparam int PREDICT_AHEAD = 8;
  localparam int MOVE_MIN_AHEAD = 64;
  localparam int DELTA_W = 24;
  // A MOVE holds the lane's command register until it applies, so its lead is kept short
  localparam int MOVE_AHEAD_W = 8;
  localparam int MAX_IN_FLIGHT = 4;
  localparam int LEVEL_W = $clog2(MAX_IN_FLIGHT + 1);
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int INDEX_W = $clog2(NUM_CHANNELS);
  localparam int INDEX_SPAN = 1 << INDEX_W;
  localparam int LANE_SPAN = 1 << LANE_W;
  localparam int RETRY_W = 4;
  localparam int SNAPSHOT_SPAN = ACQ_SNAPSHOT_SAMPLES * DECIMATION;

  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [2:0] {
    ACTION_NONE,
    ACTION_START,
    ACTION_STOP,
    ACTION_MOVE,
    ACTION_SETTINGS,
    ACTION_RATES,
    ACTION_PREDICT
  } action_e;

  typedef enum logic [1:0] {
    SOURCE_HOST,
    SOURCE_RELEASE,
    SOURCE_HANDOFF,
    SOURCE_PREDICT
  } source_e;

  typedef struct packed {
    action_e                       action;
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

  typedef struct packed {
    primary_code_t   pilot_code;
    primary_code_t   data_code;
    secondary_code_t sec_code;
  } codes_t;

  typedef struct packed {
    sample_n_t                     epoch_sample;
    logic signed [CARR_RATE_W-1:0] carr_rate;
  } loss_info_t;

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
  logic [NUM_CHANNELS-1:0] reacq_search;
  logic [NUM_CHANNELS-1:0] reacq_wait;
  logic [NUM_CHANNELS-1:0] release_pending;
  logic [NUM_CHANNELS-1:0][RETRY_W-1:0] retry_count;

  // Read through copies padded to the index range, so no read passes the end
  gen_t [INDEX_SPAN-1:0] gen_read;
  logic [INDEX_SPAN-1:0] active_read;
  logic [INDEX_SPAN-1:0] antenna_read;
  logic [INDEX_SPAN-1:0] reacquire_read;
  logic [INDEX_SPAN-1:0] search_read;
  logic [INDEX_SPAN-1:0] wait_read;

  assign gen_read = (INDEX_SPAN * GEN_W)'(gen);
  assign active_read = INDEX_SPAN'(active);
  assign antenna_read = INDEX_SPAN'(antenna);
  assign reacquire_read = INDEX_SPAN'(reacquire);
  assign search_read = INDEX_SPAN'(reacq_search);
  assign wait_read = INDEX_SPAN'(reacq_wait);

  // Release requests, lowest channel first
  logic release_any;
  channel_t release_channel;
  logic free_any;
  channel_t free_channel;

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

  // Channels that can be served now: a free choice of window, or a complete capture to freeze
  logic capture_fresh;
  logic [ANTENNA_W-1:0] capture_antenna;
  logic [NUM_CHANNELS-1:0] reacq_eligible;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reacq_eligible[c] = reacq_pending[c] && (!reacq_wait[c] || (capture_fresh && antenna[c] == capture_antenna));
    end
  end

  // Lowest pending channel, whose antenna the capture follows while no channel is eligible
  logic waiting_any;
  channel_t waiting_channel;

  kg_mgr_first_set #(
      .WIDTH(NUM_CHANNELS)
  ) u_reacq_waiting (
      .bits (reacq_pending),
      .found(waiting_any),
      .index(waiting_channel)
  );

  // Reacquisition requests, round-robin from the channel after the last one served
  logic [NUM_CHANNELS-1:0] reacq_upper;
  logic reacq_upper_any;
  channel_t reacq_upper_channel;
  logic reacq_any;
  channel_t reacq_low_channel;
  channel_t reacq_channel;
  index_t reacq_pointer;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) reacq_upper[c] = reacq_eligible[c] && (c >= int'(reacq_pointer));
  end

  kg_mgr_first_set #(
      .WIDTH(NUM_CHANNELS)
  ) u_reacq_upper (
      .bits (reacq_upper),
      .found(reacq_upper_any),
      .index(reacq_upper_channel)
  );

  kg_mgr_first_set #(
      .WIDTH(NUM_CHANNELS)
  ) u_reacq_low (
      .bits (reacq_eligible),
      .found(reacq_any),
      .index(reacq_low_channel)
  );

  assign reacq_channel = reacq_upper_any ? reacq_upper_channel : reacq_low_channel;

  // Per-channel codes and loss data for reacquisition, in arrays of the full index range so no read
  // passes the end, and each kept under the flop limit
  logic codes_we;
  index_t codes_waddr;
  codes_t codes_wdata;
  codes_t codes_rdata;
  logic loss_we;
  index_t loss_waddr;
  loss_info_t loss_wdata;
  loss_info_t loss_rdata;
  logic reacq_pick;

  kg_ram_1r1w #(
      .WIDTH(2 * $bits(primary_code_t)),
      .DEPTH(INDEX_SPAN)
  ) u_primary_codes (
      .clk  (clk),
      .re   (reacq_pick),
      .raddr(index_t'(reacq_channel)),
      .rdata({codes_rdata.pilot_code, codes_rdata.data_code}),
      .we   (codes_we),
      .waddr(codes_waddr),
      .wdata({codes_wdata.pilot_code, codes_wdata.data_code})
  );

  kg_ram_1r1w #(
      .WIDTH($bits(secondary_code_t)),
      .DEPTH(INDEX_SPAN)
  ) u_secondary_codes (
      .clk  (clk),
      .re   (reacq_pick),
      .raddr(index_t'(reacq_channel)),
      .rdata(codes_rdata.sec_code),
      .we   (codes_we),
      .waddr(codes_waddr),
      .wdata(codes_wdata.sec_code)
  );

  kg_ram_1r1w #(
      .WIDTH(SAMPLE_N_W),
      .DEPTH(INDEX_SPAN)
  ) u_loss_epochs (
      .clk  (clk),
      .re   (reacq_pick),
      .raddr(index_t'(reacq_channel)),
      .rdata(loss_rdata.epoch_sample),
      .we   (loss_we),
      .waddr(loss_waddr),
      .wdata(loss_wdata.epoch_sample)
  );

  kg_ram_1r1w #(
      .WIDTH(CARR_RATE_W),
      .DEPTH(INDEX_SPAN)
  ) u_loss_rates (
      .clk  (clk),
      .re   (reacq_pick),
      .raddr(index_t'(reacq_channel)),
      .rdata(loss_rdata.carr_rate),
      .we   (loss_we),
      .waddr(loss_waddr),
      .wdata(loss_wdata.carr_rate)
  );

  // Frozen window of a reacquisition search, one cycle behind the engine's report
  logic [2:0] window_need;
  sample_n_t window_back;
  logic frozen_fits;
  logic [ANTENNA_W-1:0] frozen_antenna;
  sample_n_t frozen_last_n0;
  sample_n_t frozen_n0;
  logic window_changed;

  always_comb begin
    case (reacq_cfg.noncoh_count)
      3'd0, 3'd1: begin
        window_need = 3'd1;
        window_back = '0;
      end
      3'd2: begin
        window_need = 3'd2;
        window_back = SAMPLE_N_W'(SNAPSHOT_SPAN);
      end
      3'd3: begin
        window_need = 3'd3;
        window_back = SAMPLE_N_W'(2 * SNAPSHOT_SPAN);
      end
      default: begin
        window_need = 3'd4;
        window_back = SAMPLE_N_W'(3 * SNAPSHOT_SPAN);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_fits <= 1'b0;
      frozen_antenna <= '0;
      frozen_last_n0 <= '0;
      window_changed <= 1'b0;
    end else begin
      frozen_fits <= acq_banks.frozen_valid && (acq_banks.frozen_snapshots >= window_need);
      frozen_antenna <= acq_banks.frozen_antenna;
      frozen_last_n0 <= acq_banks.frozen_last_n0;
      window_changed <= (acq_banks.frozen_last_n0 != frozen_last_n0) || (acq_banks.frozen_antenna != frozen_antenna);
    end
  end

  always_ff @(posedge clk) begin
    frozen_n0 <= acq_banks.frozen_last_n0 - window_back;
  end

  // Prediction of a lost channel's code phase, one at a time
  logic reacq_slot;
  logic predict_fresh;
  logic predict_wait;
  logic predict_decide;
  logic predict_reuse;
  logic predict_bounce;
  sample_n_t predict_window;
  sample_n_t predict_target;
  sample_n_t predict_shift;
  sample_n_t predict_ref;
  logic predict_busy;
  logic predict_read;
  logic predict_request;
  logic predict_admit;
  channel_t predict_channel;
  gen_t predict_gen;
  logic [ANTENNA_W-1:0] predict_antenna;
  codes_t predict_codes;
  loss_info_t predict_loss;
  logic reacq_job_valid;
  logic reacq_job_ready;
  acq_job_t reacq_job;
  logic reacq_job_reuse;
  sample_n_t reacq_job_window;

  assign reacq_pick = reacq_slot && reacq_any && !predict_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      predict_busy <= 1'b0;
      predict_read <= 1'b0;
      predict_decide <= 1'b0;
      predict_request <= 1'b0;
      reacq_pointer <= '0;
    end else begin
      predict_read   <= reacq_pick;
      predict_decide <= predict_read;
      if (reacq_pick) begin
        predict_busy  <= 1'b1;
        reacq_pointer <= (int'(reacq_channel) == NUM_CHANNELS - 1) ? '0 : index_t'(reacq_channel) + 1'b1;
      end else if ((reacq_job_valid && reacq_job_ready) || predict_bounce) begin
        predict_busy <= 1'b0;
      end
      if (predict_decide && !predict_bounce) predict_request <= 1'b1;
      else if (predict_admit) predict_request <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reacq_pick) begin
      predict_fresh <= capture_fresh && (capture_antenna == antenna_read[index_t'(reacq_channel)]);
      predict_channel <= reacq_channel;
      predict_gen <= gen_read[index_t'(reacq_channel)];
      predict_antenna <= antenna_read[index_t'(reacq_channel)];
      predict_wait <= wait_read[index_t'(reacq_channel)];
    end
    if (predict_read) begin
      predict_codes <= codes_rdata;
      predict_loss <= loss_rdata;
      predict_reuse <= !predict_wait && frozen_fits && (frozen_antenna == predict_antenna) &&
          (loss_rdata.epoch_sample < frozen_n0);
      predict_window <= frozen_last_n0;
      predict_target <= frozen_n0;
    end
    if (predict_decide) predict_shift <= predict_loss.epoch_sample - predict_target + SAMPLE_N_W'(PREDICT_AHEAD);
  end

  // Send a channel that can neither reuse the frozen window nor freeze a complete capture back to wait
  assign predict_bounce = predict_decide && !predict_reuse && !predict_fresh;

  // A reuse prediction runs to the window's n0, so the reference is moved by the distance from the
  // pipeline's own target, n + PREDICT_AHEAD
  assign predict_ref = predict_reuse ? predict_shift + slot.sample_n : predict_loss.epoch_sample;

  // Search results
  mgr_event_t result_event;
  logic result_event_valid;
  logic result_event_ready;
  channel_t result_lookup;
  logic search_done;
  channel_t search_channel;
  logic result_release;
  logic handoff_request;
  logic handoff_admit;
  host_cmd_t handoff_cmd;
  logic handoff_reacq;
  logic handoff_no_channel;
  gen_t handoff_gen;

  kg_mgr_result u_result (
      .clk             (clk),
      .rst_n           (rst_n),
      .acq_results     (acq_results),
      .handoff_cfg     (handoff_cfg),
      .event_valid     (result_event_valid),
      .event_ready     (result_event_ready),
      .event_data      (result_event),
      .lookup_channel  (result_lookup),
      .lookup_gen      (gen_read[index_t'(result_lookup)]),
      .lookup_searching(search_read[index_t'(result_lookup)] && (int'(result_lookup) < NUM_CHANNELS)),
      .free_any        (free_any),
      .free_channel    (free_channel),
      .search_done     (search_done),
      .search_channel  (search_channel),
      .release_request (result_release),
      .start_valid     (handoff_request),
      .start_ready     (handoff_admit),
      .start_cmd       (handoff_cmd),
      .start_reacq     (handoff_reacq),
      .start_no_channel(handoff_no_channel),
      .start_gen       (handoff_gen)
  );

  // Credits for commands in flight
  logic s0_valid;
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
  assign credit_ok = port_enable && !s0_valid && (int'(pipe_count) + int'(queue_level) < MAX_IN_FLIGHT);
  assign admit_release = credit_ok && release_any;
  assign handoff_admit = credit_ok && !release_any && handoff_request;
  assign predict_admit = credit_ok && !release_any && !handoff_request && predict_request;
  assign admit_host = credit_ok && !release_any && !handoff_request && !predict_request && host_cmds.valid;
  assign admit = admit_release || handoff_admit || predict_admit || admit_host;
  assign host_cmds.ready = credit_ok && !release_any && !handoff_request && !predict_request;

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
      s0_cmd.channel <= release_channel;
      s0_source <= SOURCE_RELEASE;
      s0_expect_gen <= gen_read[index_t'(release_channel)];
    end else if (handoff_request) begin
      s0_cmd <= handoff_cmd;
      s0_source <= SOURCE_HANDOFF;
      s0_reacq <= handoff_reacq;
      s0_no_channel <= handoff_no_channel;
      s0_expect_gen <= handoff_gen;
    end else if (predict_request) begin
      s0_cmd <= '0;
      s0_cmd.op <= HOST_CMD_NOP;
      s0_cmd.channel <= predict_channel;
      s0_cmd.ref_sample <= predict_ref;
      s0_cmd.carr_rate <= predict_loss.carr_rate;
      s0_source <= SOURCE_PREDICT;
      s0_expect_gen <= predict_gen;
    end else begin
      s0_cmd <= host_cmds.data;
      s0_source <= SOURCE_HOST;
    end
    s0_now <= slot.sample_n;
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
  sample_n_t s1_move_ahead;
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

  // Compare the three candidates side by side rather than in a chain
  sample_n_t s0_lane_free;
  logic s0_port_late;
  logic s0_lane_late;

  assign s0_lane = lane_t'(s0_cmd.channel >> SLOT_W);
  assign s0_lane_free = lane_free[s0_lane];
  assign s0_port_late = (sched_free > s0_earliest);
  assign s0_lane_late = (s0_lane_free > s0_earliest) && (s0_lane_free > sched_free);
  assign s0_port = s0_port_late ? sched_free : s0_earliest;
  assign s0_start_accept = s0_lane_late ? s0_lane_free : s0_port;

  always_comb begin
    case (s0_cmd.op)
      HOST_CMD_START: s0_lead = SAMPLE_N_W'(FETCH_SAMPLES);
      HOST_CMD_STOP, HOST_CMD_RELEASE: s0_lead = SAMPLE_N_W'(STOP_LEAD);
      HOST_CMD_MOVE, HOST_CMD_LOOP: s0_lead = '0;
      default: s0_lead = SAMPLE_N_W'(PREDICT_AHEAD);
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

    // Measure how far a move lies ahead a stage early, because the check after the subtraction
    // misses the clock
    s1_move_ahead <= s0_cmd.move_sample - s0_now;
    s1_move_after_port <= s0_port_late ? (s0_cmd.move_sample > sched_free) : (s0_cmd.move_sample > s0_earliest);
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

  // Every lane command is booked, accepted or not, so the bound only grows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_free <= '0;
      lane_free  <= '0;
    end else if (s1_valid) begin
      case (s1_cmd.op)
        HOST_CMD_START: begin
          sched_free <= s1_start_accept + SAMPLE_N_W'(FETCH_SAMPLES + 1);
          lane_free[s1_lane] <= s1_start_accept + SAMPLE_N_W'(LOAD_SAMPLES);
        end
        HOST_CMD_STOP, HOST_CMD_RELEASE: sched_free <= s1_port + SAMPLE_N_W'(STOP_LEAD + 1);
        HOST_CMD_MOVE: begin
          if (s1_cmd.move_sample >= s1_port) sched_free <= s1_cmd.move_sample + 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Stage 2: offsets and range checks
  logic s2_valid;
  // The reference sample is used up in stage 1 and the millisecond index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  host_cmd_t s2_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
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
    delta_low = {1'b0, s1_base[DELTA_W-1:0]} - {1'b0, s1_ref_early[DELTA_W-1:0]};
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
    s2_move_ok <= (s1_move_ahead[SAMPLE_N_W-1:MOVE_AHEAD_W] == '0) &&
        (s1_move_ahead >= SAMPLE_N_W'(MOVE_MIN_AHEAD)) && s1_move_after_port;
  end

  // Decide against the channel state
  logic channel_ok;
  logic decide_accept;
  logic decide_error;
  logic decide_new_gen;
  logic decide_event;
  mgr_event_e decide_event_kind;
  action_e decide_action;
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

  // Loss of lock. The prediction uses the carrier-aided code rate and the channel's own antenna, so
  // the event's copies of them are not read.
  logic loss_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  loss_event_t loss_event;
  /* verilator lint_on UNUSEDSIGNAL */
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

  assign loss_we = loss_current && reacquire_read[loss_index];
  assign loss_waddr = loss_index;
  assign loss_wdata = '{epoch_sample: loss_event.epoch_sample, carr_rate: loss_event.carr_rate};

  // Remember the codes of every started channel
  assign codes_we = decide_accept && channel_ok && (decide_action == ACTION_START);
  assign codes_waddr = decide_index;
  assign codes_wdata = '{pilot_code: s2_cmd.pilot_code, data_code: s2_cmd.data_code, sec_code: s2_cmd.sec_code};

  // A retry waits for a new capture while its failed window is still the frozen one
  logic retry_wait;

  assign retry_wait = !frozen_fits || (handoff_cmd.ref_sample >= frozen_n0);

  // Update channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen <= '0;
      active <= '0;
      allocated <= '0;
      antenna <= '0;
      reacquire <= '0;
      reacq_pending <= '0;
      reacq_search <= '0;
      reacq_wait <= '0;
      release_pending <= '0;
      retry_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (window_changed) reacq_wait[c] <= 1'b0;
        if (admit_release && int'(release_channel) == c) release_pending[c] <= 1'b0;
        if (reacq_pick && int'(reacq_channel) == c) begin
          reacq_pending[c] <= 1'b0;
          reacq_search[c]  <= 1'b1;
          reacq_wait[c]    <= 1'b0;
        end
        if (predict_bounce && int'(predict_channel) == c && reacq_search[c] && gen[c] == predict_gen) begin
          reacq_pending[c] <= 1'b1;
          reacq_search[c]  <= 1'b0;
          reacq_wait[c]    <= 1'b1;
        end
        // Drop a failed search's release when a host command took the channel as the result was decided
        if (search_done && int'(search_channel) == c) begin
          reacq_search[c] <= 1'b0;
          if (result_release && reacq_search[c]) begin
            if (retry_count[c] < reacq_cfg.retries) begin
              retry_count[c] <= retry_count[c] + 1'b1;
              reacq_pending[c] <= 1'b1;
              reacq_wait[c] <= retry_wait;
            end else begin
              release_pending[c] <= 1'b1;
            end
          end
        end
        if (loss_current && int'(loss_event.channel) == c) begin
          retry_count[c] <= '0;
          if (!reacquire[c]) release_pending[c] <= 1'b1;
          else if (!reacq_search[c]) reacq_pending[c] <= 1'b1;
        end
        if (decide_accept && int'(decide_channel) == c) begin
          gen[c] <= decide_gen;
          antenna[c] <= decide_antenna;
          case (decide_action)
            ACTION_START: begin
              active[c] <= 1'b1;
              allocated[c] <= 1'b1;
              reacquire[c] <= s2_cmd.loop_cfg.reacquire;
            end
            ACTION_STOP: begin
              active[c] <= 1'b0;
              if (s2_cmd.op == HOST_CMD_RELEASE) allocated[c] <= 1'b0;
            end
            ACTION_SETTINGS: reacquire[c] <= s2_cmd.loop_cfg.reacquire;
            default: ;
          endcase
          if (decide_new_gen) begin
            reacq_pending[c] <= 1'b0;
            reacq_search[c] <= 1'b0;
            reacq_wait[c] <= 1'b0;
            release_pending[c] <= 1'b0;
            retry_count[c] <= '0;
          end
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

  // Reacquisition job from a finished prediction
  kg_mgr_reacq_job u_reacq_job (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (handoff_out_valid && exit_side.action == ACTION_PREDICT),
      .in_channel   (exit_side.channel),
      .in_gen       (exit_side.gen),
      .in_phase_ok  (exit_side.phase_ok && (predict_fresh || predict_reuse)),
      .in_chip      (handoff_chip),
      .in_quarter   (handoff_frac[CODE_FRAC_W-1-:2]),
      .in_carr_rate (predict_loss.carr_rate),
      .in_antenna   (predict_antenna),
      .in_pilot_code(predict_codes.pilot_code),
      .in_data_code (predict_codes.data_code),
      .in_sec_code  (predict_codes.sec_code),
      .in_reuse     (predict_reuse),
      .in_window    (predict_window),
      .cfg          (reacq_cfg),
      .out_valid    (reacq_job_valid),
      .out_ready    (reacq_job_ready),
      .out_job      (reacq_job),
      .out_reuse    (reacq_job_reuse),
      .out_window   (reacq_job_window)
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

  // Search jobs
  logic [3:0] job_level;
  logic [COUNT_W-1:0] job_refused_count;

  kg_mgr_jobs u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_jobs          (host_jobs),
      .acq_jobs           (acq_jobs),
      .reacq_valid        (reacq_job_valid),
      .reacq_ready        (reacq_job_ready),
      .reacq_job          (reacq_job),
      .reacq_reuse        (reacq_job_reuse),
      .reacq_window       (reacq_job_window),
      .banks              (acq_banks),
      .reacq_waiting      (waiting_any || predict_busy),
      .reacq_antenna      (antenna_read[index_t'(reacq_any?reacq_channel : waiting_channel)]),
      .reacq_slot         (reacq_slot),
      .capture_fresh      (capture_fresh),
      .capture_antenna_out(capture_antenna),
      .noncoh_count       (reacq_cfg.noncoh_count),
      .hint               (acq_hint),
      .level              (job_level),
      .refused_count      (job_refused_count),
      .refused_event      (job_refused_event)
  );

  // Host event queue
  logic event_valid;
  mgr_event_t event_head;
  logic [COUNT_W-1:0] event_drop_count;

  kg_mgr_events u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_valid  (result_event_valid),
      .result_ready  (result_event_ready),
      .result_event  (result_event),
      .lost_valid    (loss_current),
      .lost_kind     (MGR_EVENT_LOST),
      .lost_channel  (loss_event.channel),
      .lost_gen      (loss_event.gen),
      .decide_valid  (decide_event),
      .decide_kind   (decide_event_kind),
      .decide_channel(decide_channel),
      .decide_gen    (decide_gen),
      .pop           (event_pop),
      .head_valid    (event_valid),
      .head          (event_head),
      .drop_count    (event_drop_count),
      .push_event    (mgr_event)
  );

  // Status and errors
  logic [COUNT_W-1:0] error_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_count <= '0;
      cmd_error_event <= 1'b0;
    end else begin
      cmd_error_event <= decide_error;
      if (decide_error && error_count != COUNT_W'(COUNT_MAX)) error_count <= error_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.active <= '0;
      status.reacq_pending <= '0;
      status.cmd_error_count <= '0;
      status.cmd_busy <= 1'b0;
      status.job_level <= '0;
      status.job_refused_count <= '0;
      status.event_drop_count <= '0;
    end else begin
      status.active <= MAX_CHANNELS'(active);
      status.reacq_pending <= MAX_CHANNELS'(reacq_pending | reacq_search);
      status.cmd_error_count <= error_count;
      status.cmd_busy <= (pipe_count != '0) || (lane_level != '0) || (loop_level != '0);
      status.job_level <= job_level;
      status.job_refused_count <= job_refused_count;
      status.event_drop_count <= event_drop_count;
    end
  end

  // The event window follows the queue head in the same cycle, so a pop is seen at once
  assign status.event_valid = event_valid;
  assign status.event_head  = event_head;

endmodule
