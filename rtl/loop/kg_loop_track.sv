// Loop-state update of one item

module kg_loop_track
  import kg_pkg::*;
  import kg_csr_pkg::loop_pullin_cfg_t;
  import kg_build_pkg::*;
  import kg_loop_pkg::*;
#(
    parameter  int ROW_W  = 1007,
    parameter  int MAG_W  = 34,
    localparam int DISC_W = 16
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                         [           15:0] step,
    input  logic                                           is_dump,
    input  logic                                           is_sync,
    /* verilator lint_off UNUSEDSIGNAL */
    // Antenna and the record fields of the event are not needed here
    input  loop_cmd_t                                      cmd,
    input  dump_event_t                                    dump,
    input  sync_result_t                                   sync_result,
    input  kg_csr_pkg::loop_global_cfg_t                   global_cfg,
    input  loop_pullin_cfg_t                               pullin_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed                  [     DISC_W-1:0] pll_disc,
    input  logic                         [     DISC_W-1:0] prompt_angle,
    input  logic                         [     DISC_W-1:0] coherent_angle,
    input  coherent_sum_t                                  coherent_sum,
    input  logic                         [      MAG_W-1:0] prompt_mag,
    input  logic signed                  [      TAP_W-1:0] data_i,
    input  logic signed                  [      TAP_W-1:0] pilot_i,
    input  logic signed                  [      TAP_W-1:0] pilot_q,
    input  logic signed                  [     DISC_W-1:0] quotient,
    output logic                                           coherent_write,
    output coherent_sum_t                                  coherent_value,
    output logic                                           result_stream,
    output sample_n_t                                      result_apply_sample,
    output logic                         [  SEC_IDX_W-1:0] result_sec_adjust,
    output logic signed                  [     DISC_W-1:0] result_coherent_disc,
    output sample_n_t                                      result_epoch_sample,
    output logic                                           result_request,
    output sync_req_t                                      result_sync_req,
    output logic                                           result_sync_found,
    output logic                                           result_sync_failed,
    output logic                                           result_sync_stale,
    output logic                                           result_live,
    output logic                                           result_stale,
    output logic                                           result_loss,
    output logic signed                  [     DISC_W-1:0] result_fll_disc,
    output logic signed                  [      TAP_W-1:0] result_soft_symbol,
    output logic                                           result_symbol,
    output logic signed                  [CARR_RATE_W-1:0] result_carr_rate,
    output logic                         [CODE_RATE_W-1:0] result_code_rate,
    output logic signed                  [ SUBC_OFS_W-1:0] result_subc_ofs,
    output logic                                           result_sub_dump,
    output chan_status_t                                   result_status
);

  localparam int ACC_W = 56;
  localparam int HALF_N_W = SAMPLE_N_W / 2;
  localparam int FREQ_FRAC_W = 24;
  localparam int STAT_W = 36;
  localparam int COUNT_W = 8;
  localparam int SOFT_COUNT_W = 4;
  localparam int PULL_COUNT_W = 10;

  localparam logic [DISC_W-1:0] PLL_LOCK_LIMIT = 16'd4096;
  localparam logic signed [DISC_W-1:0] FLL_LOCK_LIMIT = 16'sd910;
  localparam logic [DISC_W-1:0] PLL_ERROR_START = 16'd8192;
  localparam int AVERAGE_SHIFT_SHORT = 4;
  localparam int AVERAGE_SHIFT_LONG = 1;
  localparam logic [PULL_COUNT_W-1:0] PULL_IN_LIMIT = 10'd1000;
  localparam logic [SOFT_COUNT_W-1:0] SYMBOL_MS = 4'd10;
  localparam int SLL_SHIFT = 4;
  localparam int SLL_PROD_W = DISC_W + COEF_W + 5;
  localparam int SLL_COEF_W = COEF_W + 4;
  localparam int SLL_SPLIT_W = SLL_COEF_W / 2;
  localparam int SLL_PART_W = DISC_W + SLL_SPLIT_W + 1;
  localparam logic signed [SUBC_OFS_W-1:0] QUARTER_PERIOD = 32'sh4000_0000;
  localparam logic signed [SUBC_OFS_W-1:0] HALF_PERIOD = 32'sh8000_0000;
  localparam int PROP_W = DISC_W + COEF_W + 3;
  localparam int PUSH_W = PROP_W + 16;
  localparam int PUSH_SHIFT = 32;
  localparam logic [15:0] SAMPLES_PER_MS = 16'(SAMPLE_RATE_HZ / 1000);

  // Host rates must apply before the next dump can send its update, so the window is just under 1 ms
  localparam int HOST_WINDOW_SAMPLES = SAMPLE_RATE_HZ / 1000 - 64;
  localparam logic signed [SAMPLE_N_W-1:0] HOST_WINDOW = SAMPLE_N_W'(HOST_WINDOW_SAMPLES);

  typedef struct packed {
    loop_cfg_t                     cfg;
    logic signed [ACC_W-1:0]       acc_freq;
    logic signed [ACC_W-1:0]       acc_accel;
    logic [CODE_RATE_W-1:0]        code_base;
    logic signed [DISC_W-1:0]      prev_disc;
    logic                          prev_valid;
    logic [STAT_W-1:0]             cn0_mean;
    logic [STAT_W-1:0]             cn0_deviation;
    logic                          cn0_seeded;
    logic [COUNT_W-1:0]            pll_count;
    logic [COUNT_W-1:0]            fll_count;
    logic [COUNT_W-1:0]            code_count;
    logic                          pll_lock;
    logic                          fll_lock;
    logic                          code_lock;
    track_state_e                  state;
    logic                          sub_dump;
    logic                          polarity;
    logic signed [TAP_W-1:0]       soft_sum;
    logic [SOFT_COUNT_W-1:0]       soft_count;
    logic [PULL_COUNT_W-1:0]       pull_count;
    logic signed [SUBC_OFS_W-1:0]  subc_ofs;
    logic [COUNT_W-1:0]            side_count;
    logic [DISC_W-1:0]             pll_error_average;
    logic signed [DISC_W-1:0]      fll_error_average;
    logic [STAT_W-1:0]             cn0_previous;
    secondary_code_t               sec_code;
    sync_row_t                     sync;
    logic [3:0]                    coherent_count;
    logic signed [CARR_RATE_W-1:0] carr_rate_held;
    sample_n_t                     epoch_sample;
    host_rates_t                   host;
  } row_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic               flag;
  } detector_t;

  if ($bits(row_t) != ROW_W) begin : g_row_width_check
    $error("ROW_W must equal the loop-state row width");
  end

  channel_t channel;
  gen_t item_gen;
  logic channel_in_range;
  logic is_init;
  logic is_settings;
  logic is_stop;
  logic [ROW_W-1:0] read_row;
  gen_t lookup_gen;
  logic lookup_active;
  logic current;
  logic live;
  row_t row;
  row_t row_next;
  row_t row_write;
  row_t init_row;
  logic write_en;

  logic pll_good;
  logic fll_good;
  logic [DISC_W-1:0] pll_error;
  int unsigned average_shift;
  logic signed [DISC_W:0] pll_error_step;
  logic signed [DISC_W-1:0] fll_error_step;
  logic [DISC_W-1:0] pll_error_average;
  logic signed [DISC_W-1:0] fll_error_average;
  logic code_good;
  logic signed [DISC_W-1:0] fll_disc;
  logic [DISC_W-2:0] phase_step;
  logic signed [TAP_W-1:0] data_polarized;
  logic signed [TAP_W-1:0] soft_sum_next;
  logic [SOFT_COUNT_W-1:0] soft_count_next;
  detector_t pll_detector;
  detector_t fll_detector;
  detector_t code_detector;
  track_state_e state_next;
  logic switch_long;
  logic loss;
  logic [PULL_COUNT_W-1:0] pull_count_next;
  logic [COUNT_W-1:0] lock_limit;

  logic signed [ACC_W-1:0] acc_freq_next;
  logic signed [ACC_W-1:0] acc_accel_next;
  logic signed [CARR_RATE_W-1:0] carr_rate;
  logic signed [PROP_W-1:0] prop_product;
  logic signed [PROP_W:0] push_high;
  logic signed [PROP_W:0] push_low;
  logic signed [PUSH_W-1:0] push_sum;
  logic signed [DISC_W-1:0] prev_disc_next;

  logic [CODE_RATE_W-1:0] code_base_init;
  logic [STAT_W-1:0] mean_next;
  logic [STAT_W-1:0] deviation_next;
  logic [STAT_W-1:0] mean_rescaled;
  logic [STAT_W-1:0] deviation_rescaled;
  logic [STAT_W-1:0] previous_rescaled;
  logic [CN0_W-1:0] cn0;
  logic signed [SLL_PART_W-1:0] sll_upper;
  logic signed [SLL_PART_W-1:0] sll_lower;
  logic [SLL_COEF_W-1:0] sll_coef;
  logic signed [SUBC_OFS_W-1:0] subc_ofs_next;
  logic signed [SUBC_OFS_W-1:0] subc_ofs_stepped;
  logic [COUNT_W-1:0] side_count_next;
  logic side_step;
  pullin_widen_t widen;
  logic lock_polarity;
  logic polarity_next;
  logic is_rates;

  // Four-quadrant and coherent tracking
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields of the error selection are taken from the memory output
  row_t row_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic synced_read;
  logic [DISC_W-1:0] four_quadrant;
  logic [DISC_W-1:0] coherent_error;
  logic signed [DISC_W-1:0] loop_error;
  logic [3:0] epochs_read;
  logic [COEF_W+3:0] freq_coef;
  logic [COEF_W+7:0] accel_coef;
  logic synced;
  logic [3:0] epochs;
  logic pll_run;
  logic hold;
  logic [3:0] coherent_count_next;
  coherent_sum_t wiped_prompt;

  // Host rates
  sample_n_t base_apply;
  logic [HALF_N_W:0] host_lead_low;
  logic [HALF_N_W-1:0] host_lead_high;
  logic signed [SAMPLE_N_W-1:0] host_lead;
  logic host_due;
  sample_n_t apply_sample;
  logic signed [CARR_RATE_W-1:0] host_carr_rate;
  logic [CODE_RATE_W-1:0] host_code_rate;
  logic signed [CARR_RATE_W-1:0] held_rate;
  logic stream;

  // Secondary sync
  sync_row_t sync_next;
  logic sync_apply;
  logic sync_request;
  logic sync_found;
  logic sync_failed;
  logic sync_stale;

  assign is_init = !is_dump && !is_sync && (cmd.kind == LOOP_ITEM_INIT);
  assign is_settings = !is_dump && !is_sync && (cmd.kind == LOOP_ITEM_SETTINGS);
  assign is_stop = !is_dump && !is_sync && (cmd.kind == LOOP_ITEM_STOP);
  assign is_rates = !is_dump && !is_sync && (cmd.kind == LOOP_ITEM_RATES);
  assign channel = is_dump ? {dump.lane, dump.slot} : is_sync ? sync_result.channel : cmd.channel;
  assign item_gen = is_dump ? dump.gen : is_sync ? sync_result.gen : cmd.gen;
  assign channel_in_range = channel < CHANNEL_W'(NUM_CHANNELS);
  assign current = channel_in_range && lookup_active && (lookup_gen == item_gen);
  assign lock_limit = (row.cfg.lock_count == '0) ? COUNT_W'(1) : row.cfg.lock_count;

  // Row memory and generation table
  kg_loop_state #(
      .ROW_W(ROW_W)
  ) u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_en       (step[1] && channel_in_range && !is_init && !is_stop),
      .read_channel  (channel),
      .read_row      (read_row),
      .write_en      (write_en),
      .write_channel (channel),
      .write_row     (row_write),
      .lookup_channel(channel),
      .lookup_gen    (lookup_gen),
      .lookup_active (lookup_active),
      .table_write   (step[15] && channel_in_range && (is_init || is_stop)),
      .table_channel (channel),
      .table_gen     (cmd.gen),
      .table_active  (is_init)
  );

  // Drop the writeback if the generation moved since the read
  assign write_en = step[15] && (is_init ? channel_in_range : (live && current && !is_stop));

  kg_loop_filter #(
      .ACC_W(ACC_W)
  ) u_filter (
      .clk             (clk),
      .step            (step),
      .pll_error       (loop_error),
      .fll_disc        (fll_disc),
      .quotient        (quotient),
      .cfg             (row.cfg),
      .fll_on          (row.state == TRACK_PULL_IN),
      .widen           (widen),
      .freq_coef       (freq_coef),
      .accel_coef      (accel_coef),
      .long_dump       (!row.sub_dump),
      .hold            (hold),
      .held_rate       (held_rate),
      .stream          (stream),
      .stream_code_rate(host_code_rate),
      .acc_freq        (row.acc_freq),
      .acc_accel       (row.acc_accel),
      .code_base       (row.code_base),
      .init            (is_init),
      .init_carr_rate  (cmd.carr_rate),
      .init_code_rate  (cmd.code_rate),
      .acc_freq_next   (acc_freq_next),
      .acc_accel_next  (acc_accel_next),
      .carr_rate       (carr_rate),
      .prop_product    (prop_product),
      .code_rate       (result_code_rate),
      .code_base_init  (code_base_init)
  );

  kg_loop_cn0 #(
      .MAG_W(MAG_W)
  ) u_cn0 (
      .clk               (clk),
      .step              (step),
      .magnitude         (prompt_mag),
      .seeded            (row.cn0_seeded),
      .long_dump         (!row.sub_dump),
      .mean              (row.cn0_mean),
      .deviation         (row.cn0_deviation),
      .previous          (row.cn0_previous),
      .mean_next         (mean_next),
      .deviation_next    (deviation_next),
      .mean_rescaled     (mean_rescaled),
      .deviation_rescaled(deviation_rescaled),
      .previous_rescaled (previous_rescaled),
      .cn0               (cn0)
  );

  function automatic detector_t step_detector(input detector_t old, input logic good, input logic [COUNT_W-1:0] limit);
    detector_t result;
    if (good) begin
      result.count = (old.count >= limit) ? limit : old.count + 1'b1;
    end else begin
      result.count = (old.count == '0) ? '0 : old.count - 1'b1;
    end
    if (result.count == limit) begin
      result.flag = 1'b1;
    end else if (result.count == '0) begin
      result.flag = 1'b0;
    end else begin
      result.flag = old.flag;
    end
    return result;
  endfunction

  // Initial row of a started channel
  always_comb begin
    init_row                   = '0;
    init_row.cfg               = cmd.cfg;
    init_row.acc_freq          = ACC_W'(cmd.carr_rate) <<< 24;
    init_row.code_base         = code_base_init;
    init_row.state             = TRACK_PULL_IN;
    init_row.sub_dump          = 1'b1;
    init_row.pll_error_average = PLL_ERROR_START;
    init_row.sec_code          = cmd.sec_code;
    init_row.sync.state        = SYNC_COLLECT;
    init_row.carr_rate_held    = cmd.carr_rate;
    init_row.epoch_sample      = cmd.start_sample;
    init_row.host.carr_rate    = cmd.carr_rate;
    init_row.host.code_rate    = cmd.code_rate;
  end

  // The code rate of a dump comes out with the row, so it joins the row on the way to the memory
  always_comb begin
    row_write = row_next;
    if (is_dump) row_write.host.code_rate = result_code_rate;
  end

  // Four-quadrant error once synchronized, from the row as it is read
  assign row_read = row_t'(read_row);
  assign synced_read = row_read.sync.state == SYNC_DONE;
  assign four_quadrant = prompt_angle + {dump.sec_chip ^ row_read.polarity, 15'd0};
  assign coherent_error = coherent_angle + {row_read.polarity, 15'd0};
  assign epochs_read = synced_read ? coherent_epochs(row_read.cfg.coherent_epochs) : 4'd1;

  // Scale the integrator coefficients by the coherent epochs here, so no wide multiply follows the error
  always_ff @(posedge clk) begin
    if (step[2]) begin
      freq_coef  <= row_read.cfg.pll_k2 * epochs_read;
      accel_coef <= row_read.cfg.pll_k3 * (epochs_read * epochs_read);
    end
  end

  always_ff @(posedge clk) begin
    if (step[2]) begin
      loop_error <= pll_disc;
      if (synced_read) loop_error <= (row_read.coherent_count == '0) ? four_quadrant : coherent_error;
    end
  end

  // Coherent interval and loop scale
  assign synced = row.sync.state == SYNC_DONE;
  assign epochs = synced ? coherent_epochs(row.cfg.coherent_epochs) : 4'd1;
  assign stream = row.cfg.stream_mode;

  always_ff @(posedge clk) begin
    if (step[3]) begin
      pll_run <= !synced || (row.coherent_count + 1'b1 >= epochs);
    end
    if (step[4]) begin
      hold <= stream || !pll_run;
      coherent_count_next <= (synced && !pll_run) ? row.coherent_count + 1'b1 : '0;
    end
  end

  // Secondary chip wiped from the prompt, 1 counting as -1
  always_comb begin
    wiped_prompt.i = COHERENT_W'(pilot_i);
    wiped_prompt.q = COHERENT_W'(pilot_q);
    if (dump.sec_chip) begin
      wiped_prompt.i = -COHERENT_W'(pilot_i);
      wiped_prompt.q = -COHERENT_W'(pilot_q);
    end
  end

  // Host rates due by the next dump take effect with this update
  // The lead is subtracted in halves and joined a step later, so no carry runs the full 48 bits in one step.
  assign host_lead = $signed({host_lead_high - HALF_N_W'(host_lead_low[HALF_N_W]), host_lead_low[HALF_N_W-1:0]});

  always_ff @(posedge clk) begin
    if (step[3]) begin
      base_apply <= dump.sample + SAMPLE_N_W'(global_cfg.apply_delay);
    end
    if (step[4]) begin
      host_lead_low  <= {1'b0, row.host.next_sample[HALF_N_W-1:0]} - {1'b0, base_apply[HALF_N_W-1:0]};
      host_lead_high <= row.host.next_sample[SAMPLE_N_W-1:HALF_N_W] - base_apply[SAMPLE_N_W-1:HALF_N_W];
    end
    if (step[5]) begin
      host_due       <= row.host.next_valid && (host_lead < HOST_WINDOW);
      apply_sample   <= base_apply;
      host_carr_rate <= row.host.carr_rate;
      host_code_rate <= row.host.code_rate;
      if (row.host.next_valid && (host_lead < HOST_WINDOW)) begin
        host_carr_rate <= row.host.next_carr_rate;
        host_code_rate <= row.host.next_code_rate;
        if (host_lead > 0) apply_sample <= row.host.next_sample;
      end
    end
  end

  assign held_rate = stream ? host_carr_rate : row.carr_rate_held;

  kg_loop_sync u_sync (
      .clk            (clk),
      .step           (step),
      .dump_item      (is_dump),
      .sync_item      (is_sync),
      .live           (live),
      .result         (sync_result),
      .row            (row.sync),
      .tracking_10ms  (row.state == TRACK_LOCKED && !row.sub_dump),
      .epoch          (dump.epoch),
      .sec_idx        (dump.sec_idx),
      .prompt_negative(pilot_i[TAP_W-1]),
      .pll_lock       (pll_detector.flag),
      .loss           (loss),
      .side_step      (side_step),
      .enable         (global_cfg.sync_enable),
      .sign_setting   (global_cfg.sync_signs),
      .row_next       (sync_next),
      .apply          (sync_apply),
      .request        (sync_request),
      .found          (sync_found),
      .failed         (sync_failed),
      .stale          (sync_stale)
  );

  always_ff @(posedge clk) begin
    // Check generation and read the row
    if (step[1]) begin
      live <= current;
    end

    if (step[2]) begin
      row <= row_t'(read_row);
    end

    // Frequency error, phase test and soft symbol
    if (step[3]) begin
      fll_disc <= row.prev_valid ? {phase_step[DISC_W-2], phase_step} : '0;
      pll_error <= pll_disc[DISC_W-1] ? DISC_W'(-pll_disc) : DISC_W'(pll_disc);
      soft_sum_next <= row.soft_sum + data_polarized;
      soft_count_next <= (row.soft_count == '1) ? row.soft_count : row.soft_count + 1'b1;
    end

    // Average the phase and frequency errors for the lock tests, briefly on 10 ms dumps
    if (step[4]) begin
      pll_error_average <= row.pll_error_average + DISC_W'(pll_error_step >>> average_shift);
      if (row.prev_valid) begin
        fll_error_average <= row.fll_error_average + DISC_W'(fll_error_step >>> average_shift);
      end else begin
        fll_error_average <= row.fll_error_average;
      end
    end

    if (step[5]) begin
      pll_good <= pll_error_average <= PLL_LOCK_LIMIT;
      fll_good <= (fll_error_average <= FLL_LOCK_LIMIT) && (fll_error_average >= -FLL_LOCK_LIMIT);
    end

    // Code lock from the new estimate
    if (step[9]) begin
      code_good <= cn0 >= row.cfg.cn0_lock_min;
    end

    // Step the detectors
    if (step[10]) begin
      pll_detector  <= step_detector({row.pll_count, row.pll_lock}, pll_good, lock_limit);
      code_detector <= step_detector({row.code_count, row.code_lock}, code_good, lock_limit);
      if (row.prev_valid) begin
        fll_detector <= step_detector({row.fll_count, row.fll_lock}, fll_good, lock_limit);
      end else begin
        fll_detector <= {row.fll_count, row.fll_lock};
      end
    end

    // Take the proportional push of the next millisecond out of the FLL reference phase
    if (step[5]) begin
      push_high <= $signed(prop_product[PROP_W-1:16]) * $signed({1'b0, SAMPLES_PER_MS});
      push_low  <= $signed({1'b0, prop_product[15:0]}) * $signed({1'b0, SAMPLES_PER_MS});
    end

    if (step[6]) begin
      push_sum <= (PUSH_W'(push_high) <<< 16) + PUSH_W'(push_low);
    end

    if (step[7]) begin
      prev_disc_next <= pll_disc;
      if (row.sub_dump && !hold) prev_disc_next <= pll_disc - DISC_W'(push_sum >>> PUSH_SHIFT);
    end

    // Subcarrier loop on the divider's first result, with the gain scaled beforehand and taken in two parts
    if (step[10]) begin
      sll_coef <= row.sub_dump ? SLL_COEF_W'(row.cfg.sll_k1) << widen.sll :
          (SLL_COEF_W'(row.cfg.sll_k1) << 3) + (SLL_COEF_W'(row.cfg.sll_k1) << 1);
    end
    if (step[11]) begin
      sll_upper <= quotient * $signed({1'b0, sll_coef[SLL_COEF_W-1:SLL_SPLIT_W]});
      sll_lower <= quotient * $signed({1'b0, sll_coef[SLL_SPLIT_W-1:0]});
    end

    // Join the parts and the offset in one sum. The offset enters above the shift, which leaves the
    // truncated result as it was, so that no carry chain follows another.
    if (step[12]) begin
      subc_ofs_next <= stream ? row.subc_ofs : SUBC_OFS_W'(((SLL_PROD_W'(sll_upper) <<< SLL_SPLIT_W) +
          SLL_PROD_W'(sll_lower) + (SLL_PROD_W'(row.subc_ofs) <<< SLL_SHIFT)) >>> SLL_SHIFT);
    end

    // Step half a period off a side peak
    if (step[13]) begin
      side_step <= 1'b0;
      subc_ofs_stepped <= subc_ofs_next;
      side_count_next <= '0;
      if (!stream && (subc_ofs_next > QUARTER_PERIOD || subc_ofs_next < -QUARTER_PERIOD)) begin
        if (row.side_count + 1'b1 >= lock_limit) begin
          side_step <= 1'b1;
          subc_ofs_stepped <= subc_ofs_next + HALF_PERIOD;
        end else begin
          side_count_next <= row.side_count + 1'b1;
        end
      end
    end

    // Resolve the Costas half cycle from the wiped pilot at lock
    if (step[3]) begin
      lock_polarity <= pilot_i[TAP_W-1] ^ dump.sec_chip;
    end

    if (step[12]) begin
      polarity_next <= switch_long ? lock_polarity : row.polarity;
    end

    // Switch to 10 ms dumps or declare loss
    if (step[11]) begin
      state_next <= row.state;
      switch_long <= 1'b0;
      loss <= 1'b0;
      pull_count_next <= row.pull_count;
      case (row.state)
        TRACK_PULL_IN: begin
          pull_count_next <= (row.pull_count == '1) ? row.pull_count : row.pull_count + 1'b1;
          if (pll_detector.flag && fll_detector.flag && code_detector.flag && dump.epoch) begin
            state_next  <= TRACK_LOCKED;
            switch_long <= 1'b1;
          end else if (row.pull_count + 1'b1 == PULL_IN_LIMIT) begin
            state_next <= TRACK_LOST;
            loss       <= 1'b1;
          end
        end
        TRACK_LOCKED: begin
          if (!code_detector.flag || (!pll_detector.flag && !fll_detector.flag)) begin
            state_next <= TRACK_LOST;
            loss       <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign data_polarized = row.polarity ? -data_i : data_i;
  assign widen = pullin_widen(pullin_cfg, row.state == TRACK_PULL_IN, row.pull_count);
  assign phase_step = pll_disc[DISC_W-2:0] - row.prev_disc[DISC_W-2:0];
  assign average_shift = row.sub_dump ? AVERAGE_SHIFT_SHORT : AVERAGE_SHIFT_LONG;
  assign pll_error_step = $signed({1'b0, pll_error} - {1'b0, row.pll_error_average});
  assign fll_error_step = fll_disc - row.fll_error_average;

  // Assemble the new row and results
  always_ff @(posedge clk) begin
    if (step[14]) begin
      if (is_init) begin
        row_next <= init_row;
      end else if (is_settings) begin
        row_next     <= row;
        row_next.cfg <= cmd.cfg;
        // Clear the acceleration as well, because it is held per update of the old interval
        if (cmd.cfg.coherent_epochs != row.cfg.coherent_epochs) begin
          row_next.coherent_count <= '0;
          row_next.acc_accel      <= '0;
        end
      end else if (is_rates) begin
        row_next                     <= row;
        row_next.host.next_carr_rate <= cmd.carr_rate;
        row_next.host.next_code_rate <= cmd.code_rate;
        row_next.host.next_sample    <= cmd.start_sample;
        row_next.host.next_valid     <= 1'b1;
      end else if (is_sync) begin
        row_next      <= row;
        row_next.sync <= sync_next;
      end else begin
        row_next.cfg                 <= row.cfg;
        row_next.acc_freq            <= acc_freq_next;
        row_next.acc_accel           <= acc_accel_next;
        row_next.code_base           <= row.code_base;
        row_next.prev_disc           <= prev_disc_next;
        row_next.prev_valid          <= !switch_long;
        row_next.cn0_mean            <= switch_long ? mean_rescaled : mean_next;
        row_next.cn0_deviation       <= switch_long ? deviation_rescaled : deviation_next;
        row_next.cn0_seeded          <= 1'b1;
        row_next.pll_count           <= pll_detector.count;
        row_next.fll_count           <= fll_detector.count;
        row_next.code_count          <= code_detector.count;
        row_next.pll_lock            <= pll_detector.flag;
        row_next.fll_lock            <= fll_detector.flag;
        row_next.code_lock           <= code_detector.flag;
        row_next.state               <= state_next;
        row_next.sub_dump            <= row.sub_dump && !switch_long;
        row_next.polarity            <= polarity_next ^ side_step;
        row_next.subc_ofs            <= subc_ofs_stepped;
        row_next.side_count          <= side_count_next;
        row_next.pll_error_average   <= pll_error_average;
        row_next.fll_error_average   <= fll_error_average;
        row_next.cn0_previous        <= switch_long ? previous_rescaled : STAT_W'(prompt_mag);
        row_next.pull_count          <= pull_count_next;
        row_next.sec_code            <= row.sec_code;
        row_next.sync                <= sync_next;
        row_next.coherent_count      <= (loss || side_step) ? '0 : coherent_count_next;
        row_next.carr_rate_held      <= carr_rate;
        row_next.epoch_sample        <= dump.epoch ? dump.sample : row.epoch_sample;
        row_next.host.carr_rate      <= carr_rate;
        row_next.host.next_carr_rate <= row.host.next_carr_rate;
        row_next.host.next_code_rate <= row.host.next_code_rate;
        row_next.host.next_sample    <= row.host.next_sample;
        row_next.host.next_valid     <= row.host.next_valid && !(stream && host_due);
        if (sync_apply) row_next.polarity <= row.sync.polarity;
        if (sync_apply && coherent_epochs(row.cfg.coherent_epochs) != 4'd1) row_next.acc_accel <= '0;
        if (stream) begin
          row_next.acc_freq  <= ACC_W'(host_carr_rate) <<< FREQ_FRAC_W;
          row_next.acc_accel <= '0;
          row_next.code_base <= code_base_init;
        end
        if (!row.sub_dump) begin
          row_next.soft_sum   <= '0;
          row_next.soft_count <= '0;
        end else if (dump.epoch) begin
          row_next.soft_sum   <= '0;
          row_next.soft_count <= '0;
        end else begin
          row_next.soft_sum   <= soft_sum_next;
          row_next.soft_count <= soft_count_next;
        end
      end

      result_live <= is_dump && live;
      result_stale <= is_dump && !live;
      result_loss <= is_dump && live && loss;
      result_fll_disc <= fll_disc;
      result_carr_rate <= carr_rate;
      result_subc_ofs <= subc_ofs_stepped;
      result_sub_dump <= row.sub_dump && !switch_long;
      result_status.cn0 <= cn0;
      result_status.state <= state_next;
      result_status.pll_lock <= pll_detector.flag;
      result_status.fll_lock <= fll_detector.flag;
      result_status.code_lock <= code_detector.flag;
      result_status.sec_sync <= sync_next.state == SYNC_DONE;
      result_status.polarity <= sync_apply ? row.sync.polarity : polarity_next ^ side_step;
      result_stream <= is_dump && live && stream;
      result_apply_sample <= (stream && host_due) ? apply_sample : base_apply;
      result_sec_adjust <= sync_apply ? row.sync.offset : '0;
      result_coherent_disc <= (synced && pll_run) ? loop_error : '0;
      result_epoch_sample <= dump.epoch ? dump.sample : row.epoch_sample;
      result_request <= sync_request;
      result_sync_found <= sync_found;
      result_sync_failed <= sync_failed;
      result_sync_stale <= sync_stale;
      result_sync_req <= '{
          channel: channel,
          gen: item_gen,
          sec_code: row.sec_code,
          count: sync_next.count,
          start_idx: sync_next.start_idx,
          signs: sync_next.signs
      };
      coherent_write <= is_dump && live && current && synced;
      coherent_value <= (row.coherent_count == '0) ? wiped_prompt : coherent_sum;
      if (!row.sub_dump) begin
        result_symbol      <= dump.epoch;
        result_soft_symbol <= dump.epoch ? data_polarized : '0;
      end else begin
        result_symbol      <= dump.epoch && (soft_count_next == SYMBOL_MS);
        result_soft_symbol <= (dump.epoch && (soft_count_next == SYMBOL_MS)) ? soft_sum_next : '0;
      end
    end
  end

endmodule
