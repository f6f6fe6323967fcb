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
           kg_notch_if.sink    notch,
    input  handoff_cfg_t       handoff_cfg,
    input  reacq_cfg_t         reacq_cfg,
    input  logic               event_pop,
    output mgr_status_t        status,
    output logic               cmd_error_event,
    output logic               job_refused_event,
    output logic               mgr_event,
    output logic               notch_event
);

  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int INDEX_W = $clog2(NUM_CHANNELS);
  localparam int INDEX_SPAN = 1 << INDEX_W;
  localparam int RETRY_W = 4;
  localparam int SNAPSHOT_SPAN = ACQ_SNAPSHOT_SAMPLES * DECIMATION;

  typedef logic [INDEX_W-1:0] index_t;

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
  sample_n_t window_back_ahead;
  logic [2:0] window_need_q;
  sample_n_t window_back_q;
  sample_n_t window_back_ahead_q;
  logic frozen_fits;
  logic [ANTENNA_W-1:0] frozen_antenna;
  sample_n_t frozen_last_n0;
  sample_n_t frozen_n0;
  sample_n_t frozen_base;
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
    window_back_ahead = window_back + SAMPLE_N_W'(MGR_PREDICT_AHEAD);
  end

  // Register the window's span
  // The span and the snapshot count it needs follow the reacquisition settings one cycle late, so that
  // the subtractions below start from registers on both sides.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_need_q <= 3'd1;
      window_back_q <= '0;
      window_back_ahead_q <= SAMPLE_N_W'(MGR_PREDICT_AHEAD);
    end else begin
      window_need_q <= window_need;
      window_back_q <= window_back;
      window_back_ahead_q <= window_back_ahead;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_fits <= 1'b0;
      frozen_antenna <= '0;
      frozen_last_n0 <= '0;
      window_changed <= 1'b0;
    end else begin
      frozen_fits <= acq_banks.frozen_valid && (acq_banks.frozen_snapshots >= window_need_q);
      frozen_antenna <= acq_banks.frozen_antenna;
      frozen_last_n0 <= acq_banks.frozen_last_n0;
      window_changed <= (acq_banks.frozen_last_n0 != frozen_last_n0) || (acq_banks.frozen_antenna != frozen_antenna);
    end
  end

  // Find the window's n0, and the same less the prediction's lead
  always_ff @(posedge clk) begin
    frozen_n0   <= acq_banks.frozen_last_n0 - window_back_q;
    frozen_base <= acq_banks.frozen_last_n0 - window_back_ahead_q;
  end

  // Prediction of a lost channel's code phase, one at a time
  logic reacq_slot;
  logic predict_fresh;
  logic predict_wait;
  logic predict_decide;
  logic predict_reuse;
  logic predict_bounce;
  sample_n_t predict_window;
  localparam int SHIFT_SPLIT = SAMPLE_N_W / 2;
  logic [SAMPLE_N_W-1:SHIFT_SPLIT] predict_base_high;
  logic [SHIFT_SPLIT:0] predict_shift_low;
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

  // Loss before the window, by the sign of the 48-bit difference
  sample_n_t loss_to_window;

  assign loss_to_window = loss_rdata.epoch_sample - frozen_n0;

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
          loss_to_window[SAMPLE_N_W-1];
      predict_window <= frozen_last_n0;
      predict_base_high <= frozen_base[SAMPLE_N_W-1:SHIFT_SPLIT];
    end

    // Subtract the low halves as the loss is read, and the high halves with their borrow a cycle later
    if (predict_read) begin
      predict_shift_low <= {1'b0, loss_rdata.epoch_sample[SHIFT_SPLIT-1:0]} -
          {1'b0, frozen_base[SHIFT_SPLIT-1:0]};
    end
    if (predict_decide) begin
      predict_shift <= {
        predict_loss.epoch_sample[SAMPLE_N_W-1:SHIFT_SPLIT] - predict_base_high -
            (SAMPLE_N_W - SHIFT_SPLIT)'(predict_shift_low[SHIFT_SPLIT]),
        predict_shift_low[SHIFT_SPLIT-1:0]
      };
    end
  end

  // Send a channel that can neither reuse the frozen window nor freeze a complete capture back to wait
  assign predict_bounce = predict_decide && !predict_reuse && !predict_fresh;

  // A reuse prediction runs to the window's n0, so the reference is moved by the distance from the
  // pipeline's own target, n + MGR_PREDICT_AHEAD, where n is the sample in which stage 0 takes it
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

  // Command pipeline
  kg_mgr_cmd_if cmd ();

  kg_mgr_cmd u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot     (slot),
      .host_cmds(host_cmds),
      .lane_cmd (lane_cmd),
      .loop_cmds(loop_cmds),
      .mgr      (cmd)
  );

  assign cmd.enable = port_enable;
  assign cmd.gen = gen;
  assign cmd.active = active;
  assign cmd.antenna = antenna;
  assign cmd.release_any = release_any;
  assign cmd.release_channel = release_channel;
  assign cmd.handoff_request = handoff_request;
  assign cmd.handoff_cmd = handoff_cmd;
  assign cmd.handoff_reacq = handoff_reacq;
  assign cmd.handoff_no_channel = handoff_no_channel;
  assign cmd.handoff_gen = handoff_gen;
  assign cmd.predict_request = predict_request;
  assign cmd.predict_channel = predict_channel;
  assign cmd.predict_gen = predict_gen;
  assign cmd.predict_epoch = predict_ref;
  assign cmd.predict_carr_rate = predict_loss.carr_rate;

  // Take the admissions and the decided channel
  logic admit_release;
  logic channel_ok;
  channel_t decide_channel;
  index_t decide_index;

  assign admit_release = cmd.admit_release;
  assign handoff_admit = cmd.handoff_admit;
  assign predict_admit = cmd.predict_admit;
  assign decide_channel = cmd.decide_cmd.channel;
  assign decide_index = index_t'(decide_channel);
  assign channel_ok = int'(decide_channel) < NUM_CHANNELS;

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
      !(cmd.decide_new_gen && decide_channel == loss_event.channel);

  assign loss_we = loss_current && reacquire_read[loss_index];
  assign loss_waddr = loss_index;
  assign loss_wdata = '{epoch_sample: loss_event.epoch_sample, carr_rate: loss_event.carr_rate};

  // Remember the codes of every started channel
  assign codes_we = cmd.decide_accept && channel_ok && (cmd.decide_action == ACTION_START);
  assign codes_waddr = decide_index;
  assign codes_wdata = '{
          pilot_code: cmd.decide_cmd.pilot_code,
          data_code: cmd.decide_cmd.data_code,
          sec_code: cmd.decide_cmd.sec_code
      };

  // A retry waits for a new capture while its failed window is still the frozen one
  sample_n_t failed_to_window;
  logic retry_wait;

  assign failed_to_window = handoff_cmd.ref_sample - frozen_n0;
  assign retry_wait = !frozen_fits || !failed_to_window[SAMPLE_N_W-1];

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
        // A result of the same channel in this cycle takes precedence, so the channel is never both
        // pending and released
        if (predict_bounce && int'(predict_channel) == c && reacq_search[c] && gen[c] == predict_gen &&
            !(search_done && int'(search_channel) == c)) begin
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
        if (cmd.decide_accept && int'(decide_channel) == c) begin
          gen[c] <= cmd.decide_gen;
          antenna[c] <= cmd.decide_antenna;
          case (cmd.decide_action)
            ACTION_START: begin
              active[c] <= 1'b1;
              allocated[c] <= 1'b1;
              reacquire[c] <= cmd.decide_cmd.loop_cfg.reacquire;
            end
            ACTION_STOP: begin
              active[c] <= 1'b0;
              if (cmd.decide_cmd.op == HOST_CMD_RELEASE) allocated[c] <= 1'b0;
            end
            ACTION_SETTINGS: reacquire[c] <= cmd.decide_cmd.loop_cfg.reacquire;
            default: ;
          endcase
          if (cmd.decide_new_gen) begin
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

  // Reacquisition job from a finished prediction
  kg_mgr_reacq_job u_reacq_job (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cmd.done_valid),
      .in_channel   (cmd.done_channel),
      .in_gen       (cmd.done_gen),
      .in_phase_ok  (cmd.done_phase_ok && (predict_fresh || predict_reuse)),
      .in_chip      (cmd.done_chip),
      .in_quarter   (cmd.done_quarter),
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
      .decide_valid  (cmd.decide_event),
      .decide_kind   (cmd.decide_event_kind),
      .decide_channel(decide_channel),
      .decide_gen    (cmd.decide_gen),
      .notch_valid   (notch.valid),
      .notch_ready   (notch.ready),
      .notch_event   (notch.event_data),
      .notch_drop    (notch.drop),
      .pop           (event_pop),
      .head_valid    (event_valid),
      .head          (event_head),
      .drop_count    (event_drop_count),
      .push_event    (mgr_event),
      .push_notch    (notch_event)
  );

  // Status and errors
  logic [COUNT_W-1:0] error_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_count <= '0;
      cmd_error_event <= 1'b0;
    end else begin
      cmd_error_event <= cmd.decide_error;
      if (cmd.decide_error && error_count != COUNT_W'(COUNT_MAX)) error_count <= error_count + 1'b1;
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
      status.cmd_busy <= cmd.busy;
      status.job_level <= job_level;
      status.job_refused_count <= job_refused_count;
      status.event_drop_count <= event_drop_count;
    end
  end

  // The event window follows the queue head in the same cycle, so a pop is seen at once
  assign status.event_valid = event_valid;
  assign status.event_head  = event_head;

endmodule
