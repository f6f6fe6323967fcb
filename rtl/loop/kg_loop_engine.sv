// Tracking loop engine

module kg_loop_engine
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_loop_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           kg_slot_if.sink      slot,
           kg_stream_if.sink    dump_events,
           kg_dump_rd_if.reader dump_rd,
           kg_stream_if.sink    loop_cmds,
           kg_update_if.source  loop_update,
           kg_stream_if.source  track_records,
           kg_stream_if.source  loss_events,
           kg_stream_if.source  sync_reqs,
           kg_stream_if.sink    sync_results,
    input  loop_global_cfg_t    cfg,
    input  loop_pullin_cfg_t    pullin_cfg,
    output loop_status_t        status,
    output logic                loss_event_pulse,
    output logic                sync_event
);

  localparam int BEAT = 16;
  localparam int DUMP_RD_LATENCY = 2;
  localparam int PHASE_W = $clog2(BEAT);
  localparam int TIME_W = 20;
  localparam int LATENCY_W = 16;
  localparam int MAG_W = TAP_W + 2;
  localparam int FINE_W = MAG_W + 6;
  localparam int DIV_W = FINE_W + 1;
  localparam int DISC_W = 16;
  localparam int ROW_W = 1007;
  localparam int OUT_DEPTH = 4;
  localparam int SYNC_DEPTH = 2;
  localparam int PLL_TAP = FULL_QMBOC ? TAP_QMBOC_P : TAP_PILOT_P;

  // Schedule within a beat
  localparam logic [PHASE_W-1:0] PHASE_READ = 4'd1;
  localparam logic [PHASE_W-1:0] PHASE_PROMPT = 4'd1;
  localparam logic [PHASE_W-1:0] PHASE_SUBC_EARLY = 4'd2;
  localparam logic [PHASE_W-1:0] PHASE_SUBC_LATE = 4'd3;
  localparam logic [PHASE_W-1:0] PHASE_EARLY = 4'd4;
  localparam logic [PHASE_W-1:0] PHASE_LATE = 4'd5;
  localparam logic [PHASE_W-1:0] PHASE_COHERENT = 4'd6;
  localparam logic [PHASE_W-1:0] PHASE_DIVIDE_SUBC = 4'd8;
  localparam logic [PHASE_W-1:0] PHASE_DIVIDE_CODE = 4'd10;
  localparam logic [PHASE_W-1:0] PHASE_SUBC_RESULT = 4'd11;
  localparam logic [PHASE_W-1:0] PHASE_CODE_RESULT = 4'd13;
  localparam logic [PHASE_W-1:0] PHASE_PUSH = 4'd15;

  localparam int TAG_W = 3;
  localparam logic [TAG_W-1:0] TAG_PROMPT = 3'd0;
  localparam logic [TAG_W-1:0] TAG_SUBC_EARLY = 3'd1;
  localparam logic [TAG_W-1:0] TAG_SUBC_LATE = 3'd2;
  localparam logic [TAG_W-1:0] TAG_EARLY = 3'd3;
  localparam logic [TAG_W-1:0] TAG_LATE = 3'd4;
  localparam logic [TAG_W-1:0] TAG_COHERENT = 3'd5;

  typedef struct packed {
    logic              is_dump;
    logic              is_sync;
    dump_event_t       dump;
    loop_cmd_t         cmd;
    sync_result_t      sync;
    logic [TIME_W-1:0] accept_time;
  } item_t;

  typedef struct packed {
    logic [TIME_W-1:0] accept_time;
    lane_t             lane;
    slot_t             slot;
    gen_t              gen;
    sample_n_t         apply_sample;
    loop_update_t      payload;
  } update_entry_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] pilot_i;
    logic signed [TAP_W-1:0] pilot_q;
    logic signed [TAP_W-1:0] data_i;
    logic signed [TAP_W-1:0] data_q;
  } prompts_t;

  logic [PHASE_W-1:0] phase;
  logic started;
  logic outputs_full;
  logic run;
  logic beat_start;
  logic [TIME_W-1:0] cycle_count;

  item_t item[4];
  logic [3:0] item_valid;
  logic take;
  logic take_dump;
  logic take_sync;
  dump_event_t take_event;
  loop_cmd_t take_cmd;
  sync_result_t take_result;
  dump_taps_t taps_read;
  dump_taps_t taps_issue;
  dump_taps_t taps_divide;
  dump_taps_t taps_track;
  logic [2:0] tap_shift;
  logic [2:0] tap_shift_track;

  coherent_sum_t coherent_sum;
  coherent_sum_t coherent_sum_divide;
  coherent_sum_t coherent_sum_track;
  logic [DISC_W-1:0] coherent_angle;
  logic [DISC_W-1:0] coherent_angle_track;
  logic [DISC_W-1:0] prompt_angle_track;
  logic coherent_write;
  coherent_sum_t coherent_value;
  channel_t item_channel[4];
  prompts_t prompts_discriminate;
  prompts_t prompts_track;

  logic cordic_in_valid;
  logic [TAG_W-1:0] cordic_in_tag;
  tap_acc_t cordic_operand;
  logic cordic_out_valid;
  logic [TAG_W-1:0] cordic_out_tag;
  logic [DISC_W-1:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;
  logic [FINE_W-1:0] cordic_mag_fine;
  /* verilator lint_off UNUSEDSIGNAL */
  // The Costas fold drops the half-cycle bit
  logic [DISC_W-1:0] prompt_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAG_W-1:0] prompt_mag;
  logic [FINE_W-1:0] early_mag;
  logic [FINE_W-1:0] late_mag;
  logic [FINE_W-1:0] subc_early_mag;
  logic [FINE_W-1:0] subc_late_mag;
  logic signed [DISC_W-1:0] pll_disc;
  logic [MAG_W-1:0] prompt_mag_track;

  logic divide_go;
  logic signed [DIV_W-1:0] divide_num;
  logic [DIV_W-1:0] divide_den;
  logic divide_out_valid;
  logic signed [DISC_W-1:0] divide_quotient;
  logic signed [DISC_W-1:0] dll_disc;
  logic signed [DISC_W-1:0] sll_disc;
  logic divide_phase;

  logic [15:0] step;
  logic result_live;
  logic result_stale;
  logic result_loss;
  logic signed [DISC_W-1:0] result_fll_disc;
  logic signed [TAP_W-1:0] result_soft_symbol;
  logic result_symbol;
  logic signed [CARR_RATE_W-1:0] result_carr_rate;
  logic [CODE_RATE_W-1:0] result_code_rate;
  logic signed [SUBC_OFS_W-1:0] result_subc_ofs;
  logic result_sub_dump;
  chan_status_t result_status;
  logic result_stream;
  sample_n_t result_apply_sample;
  logic [SEC_IDX_W-1:0] result_sec_adjust;
  logic signed [DISC_W-1:0] result_coherent_disc;
  sample_n_t result_epoch_sample;
  logic result_request;
  sync_req_t result_sync_req;
  logic result_sync_found;
  logic result_sync_failed;
  logic result_sync_stale;
  entry_t track_entry;
  entry_t dump_entry;
  logic sync_push_ready;
  logic sync_pop_valid;

  update_entry_t update_push;
  update_entry_t update_pop;
  logic update_push_ready;
  logic update_pop_valid;
  entry_t record_push;
  logic record_push_ready;
  loss_event_t loss_push;
  logic loss_push_ready;
  logic record_pop_valid;
  logic loss_pop_valid;
  logic push;
  logic update_accepted;
  logic loss_accepted;
  logic [TIME_W-1:0] latency;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fill levels are not needed beyond the full flags
  logic [$clog2(OUT_DEPTH+1)-1:0] update_level;
  logic [$clog2(OUT_DEPTH+1)-1:0] record_level;
  logic [$clog2(OUT_DEPTH+1)-1:0] loss_level;
  logic [$clog2(SYNC_DEPTH+1)-1:0] sync_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Taps must come back inside the read beat
  if (DUMP_RD_LATENCY < 1 || DUMP_RD_LATENCY > 14) begin : g_read_latency_check
    $error("DUMP_RD_LATENCY must be 1 to 14 cycles");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Sample time is only watched by the bound checker
  sample_n_t unused_sample;
  assign unused_sample = slot.sample_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold a beat while an output cannot take its entry
  assign outputs_full = !update_push_ready || !record_push_ready || !loss_push_ready || !sync_push_ready;
  assign run = rst_n && started && !(phase == '0 && outputs_full);
  assign beat_start = run && (phase == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b0;
      phase       <= '0;
      cycle_count <= '0;
    end else begin
      started     <= 1'b1;
      cycle_count <= cycle_count + 1'b1;
      if (run) phase <= phase + 1'b1;
    end
  end

  // Take one item per beat
  kg_loop_merge u_merge (
      .take_enable (beat_start),
      .dump_events (dump_events),
      .loop_cmds   (loop_cmds),
      .sync_results(sync_results),
      .take        (take),
      .take_dump   (take_dump),
      .take_sync   (take_sync),
      .take_event  (take_event),
      .take_cmd    (take_cmd),
      .take_result (take_result)
  );

  // Advance items one beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= '0;
    end else if (beat_start) begin
      item_valid <= {item_valid[2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_start) begin
      item[0].is_dump     <= take_dump;
      item[0].is_sync     <= take_sync;
      item[0].dump        <= take_event;
      item[0].cmd         <= take_cmd;
      item[0].sync        <= take_result;
      item[0].accept_time <= cycle_count;
      for (int stage = 1; stage < 4; stage++) begin
        item[stage] <= item[stage-1];
      end
      taps_issue                   <= taps_read;
      taps_divide                  <= taps_issue;
      taps_track                   <= taps_divide;
      tap_shift_track              <= tap_shift;
      coherent_sum_divide          <= coherent_sum;
      coherent_sum_track           <= coherent_sum_divide;
      coherent_angle_track         <= coherent_angle;
      prompt_angle_track           <= prompt_angle;
      prompts_discriminate.pilot_i <= taps_issue[PLL_TAP].i;
      prompts_discriminate.pilot_q <= taps_issue[PLL_TAP].q;
      prompts_discriminate.data_i  <= taps_issue[TAP_DATA_P].i;
      prompts_discriminate.data_q  <= taps_issue[TAP_DATA_P].q;
      prompts_track                <= prompts_discriminate;
      pll_disc                     <= {prompt_angle[DISC_W-2], prompt_angle[DISC_W-2:0]};
      prompt_mag_track             <= prompt_mag;
    end
  end

  for (genvar stage = 0; stage < 4; stage++) begin : g_item_channel
    assign item_channel[stage] = {item[stage].dump.lane, item[stage].dump.slot};
  end

  // Coherent sum of the wiped pilot prompt, read and added in the issue beat
  kg_loop_coherent u_coherent (
      .clk          (clk),
      .read         (run && phase == PHASE_PROMPT && item_valid[1] && item[1].is_dump),
      .add          (run && phase == PHASE_SUBC_EARLY && item_valid[1] && item[1].is_dump),
      .channel      (item_channel[1]),
      .sec_chip     (item[1].dump.sec_chip),
      .prompt       (taps_issue[PLL_TAP]),
      .sum          (coherent_sum),
      .write_en     (step[PHASE_PUSH] && coherent_write),
      .write_channel(item_channel[3]),
      .write_sum    (coherent_value)
  );

  // Block exponent of the streamed taps
  always_ff @(posedge clk) begin
    if (run && phase == PHASE_DIVIDE_SUBC) tap_shift <= dump_tap_shift(taps_divide);
  end

  // Read the dump slot
  assign dump_rd.req  = run && (phase == PHASE_READ) && item_valid[0] && item[0].is_dump;
  assign dump_rd.lane = item[0].dump.lane;
  assign dump_rd.slot = item[0].dump.slot;

  always_ff @(posedge clk) begin
    if (dump_rd.rvalid) taps_read <= dump_rd.taps;
  end

  // Issue prompt, early and late to the CORDIC
  always_comb begin
    cordic_in_valid = 1'b0;
    cordic_in_tag   = TAG_PROMPT;
    cordic_operand  = taps_issue[PLL_TAP];
    if (item_valid[1] && item[1].is_dump) begin
      case (phase)
        PHASE_PROMPT: cordic_in_valid = 1'b1;
        PHASE_SUBC_EARLY: begin
          cordic_in_valid = 1'b1;
          cordic_in_tag   = TAG_SUBC_EARLY;
          cordic_operand  = taps_issue[TAP_PILOT_SE];
        end
        PHASE_SUBC_LATE: begin
          cordic_in_valid = 1'b1;
          cordic_in_tag   = TAG_SUBC_LATE;
          cordic_operand  = taps_issue[TAP_PILOT_SL];
        end
        PHASE_EARLY: begin
          cordic_in_valid = 1'b1;
          cordic_in_tag   = TAG_EARLY;
          cordic_operand  = taps_issue[TAP_PILOT_E];
        end
        PHASE_LATE: begin
          cordic_in_valid = 1'b1;
          cordic_in_tag   = TAG_LATE;
          cordic_operand  = taps_issue[TAP_PILOT_L];
        end
        PHASE_COHERENT: begin
          cordic_in_valid  = 1'b1;
          cordic_in_tag    = TAG_COHERENT;
          cordic_operand.i = TAP_W'(coherent_sum.i >>> (COHERENT_W - TAP_W));
          cordic_operand.q = TAP_W'(coherent_sum.q >>> (COHERENT_W - TAP_W));
        end
        default: ;
      endcase
    end
  end

  kg_loop_cordic #(
      .IN_W (TAP_W),
      .TAG_W(TAG_W)
  ) u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (run),
      .in_valid    (cordic_in_valid),
      .in_tag      (cordic_in_tag),
      .in_i        (cordic_operand.i),
      .in_q        (cordic_operand.q),
      .out_valid   (cordic_out_valid),
      .out_tag     (cordic_out_tag),
      .out_angle   (cordic_angle),
      .out_mag     (cordic_mag),
      .out_mag_fine(cordic_mag_fine)
  );

  always_ff @(posedge clk) begin
    if (run && cordic_out_valid) begin
      case (cordic_out_tag)
        TAG_PROMPT: begin
          prompt_angle <= cordic_angle;
          prompt_mag   <= cordic_mag;
        end
        TAG_SUBC_EARLY: subc_early_mag <= cordic_mag_fine;
        TAG_SUBC_LATE: subc_late_mag <= cordic_mag_fine;
        TAG_EARLY: early_mag <= cordic_mag_fine;
        TAG_COHERENT: coherent_angle <= cordic_angle;
        default: late_mag <= cordic_mag_fine;
      endcase
    end
  end

  // Normalized early minus late, subcarrier first
  assign divide_phase = (phase == PHASE_DIVIDE_SUBC) || (phase == PHASE_DIVIDE_CODE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_go <= 1'b0;
    end else begin
      divide_go <= run && divide_phase && item_valid[2] && item[2].is_dump;
    end
  end

  always_ff @(posedge clk) begin
    if (run && phase == PHASE_DIVIDE_SUBC) begin
      divide_num <= $signed({1'b0, subc_early_mag}) - $signed({1'b0, subc_late_mag});
      divide_den <= DIV_W'(subc_early_mag) + DIV_W'(subc_late_mag);
    end else if (run && phase == PHASE_DIVIDE_CODE) begin
      divide_num <= $signed({1'b0, early_mag}) - $signed({1'b0, late_mag});
      divide_den <= DIV_W'(early_mag) + DIV_W'(late_mag);
    end
  end

  kg_loop_divider #(
      .NUM_W(DIV_W),
      .DEN_W(DIV_W)
  ) u_divider (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (run),
      .in_valid    (divide_go),
      .in_num      (divide_num),
      .in_den      (divide_den),
      .out_valid   (divide_out_valid),
      .out_quotient(divide_quotient)
  );

  always_ff @(posedge clk) begin
    if (run && divide_out_valid && phase == PHASE_SUBC_RESULT) sll_disc <= divide_quotient;
    if (run && divide_out_valid && phase == PHASE_CODE_RESULT) dll_disc <= divide_quotient;
  end

  // Loop-state update in the fourth beat
  always_comb begin
    step = '0;
    if (run && item_valid[3]) step[phase] = 1'b1;
  end

  kg_loop_track #(
      .ROW_W(ROW_W),
      .MAG_W(MAG_W)
  ) u_track (
      .clk                 (clk),
      .rst_n               (rst_n),
      .step                (step),
      .is_dump             (item[3].is_dump),
      .is_sync             (item[3].is_sync),
      .cmd                 (item[3].cmd),
      .dump                (item[3].dump),
      .sync_result         (item[3].sync),
      .global_cfg          (cfg),
      .pullin_cfg          (pullin_cfg),
      .pll_disc            (pll_disc),
      .prompt_angle        (prompt_angle_track),
      .coherent_angle      (coherent_angle_track),
      .coherent_sum        (coherent_sum_track),
      .prompt_mag          (prompt_mag_track),
      .data_i              (prompts_track.data_i),
      .pilot_i             (prompts_track.pilot_i),
      .pilot_q             (prompts_track.pilot_q),
      .quotient            (divide_quotient),
      .coherent_write      (coherent_write),
      .coherent_value      (coherent_value),
      .result_stream       (result_stream),
      .result_apply_sample (result_apply_sample),
      .result_sec_adjust   (result_sec_adjust),
      .result_coherent_disc(result_coherent_disc),
      .result_epoch_sample (result_epoch_sample),
      .result_request      (result_request),
      .result_sync_req     (result_sync_req),
      .result_sync_found   (result_sync_found),
      .result_sync_failed  (result_sync_failed),
      .result_sync_stale   (result_sync_stale),
      .result_live         (result_live),
      .result_stale        (result_stale),
      .result_loss         (result_loss),
      .result_fll_disc     (result_fll_disc),
      .result_soft_symbol  (result_soft_symbol),
      .result_symbol       (result_symbol),
      .result_carr_rate    (result_carr_rate),
      .result_code_rate    (result_code_rate),
      .result_subc_ofs     (result_subc_ofs),
      .result_sub_dump     (result_sub_dump),
      .result_status       (result_status)
  );

  // Format outputs
  assign push = step[PHASE_PUSH];

  always_comb begin
    update_push                    = '0;
    update_push.accept_time        = item[3].accept_time;
    update_push.lane               = item[3].dump.lane;
    update_push.slot               = item[3].dump.slot;
    update_push.gen                = item[3].dump.gen;
    update_push.apply_sample       = result_apply_sample;
    update_push.payload.carr_rate  = result_carr_rate;
    update_push.payload.code_rate  = result_code_rate;
    update_push.payload.subc_ofs   = result_subc_ofs;
    update_push.payload.sec_adjust = result_sec_adjust;
    update_push.payload.sub_dump   = result_sub_dump;
    update_push.payload.status     = result_status;
  end

  kg_loop_record u_record (
      .dump         (item[3].dump),
      .live         (result_live),
      .pilot_i      (prompts_track.pilot_i),
      .pilot_q      (prompts_track.pilot_q),
      .data_i       (prompts_track.data_i),
      .data_q       (prompts_track.data_q),
      .pll_disc     (pll_disc),
      .fll_disc     (result_fll_disc),
      .dll_disc     (dll_disc),
      .sll_disc     (sll_disc),
      .coherent_disc(result_coherent_disc),
      .subc_ofs     (result_subc_ofs),
      .soft_symbol  (result_soft_symbol),
      .symbol       (result_symbol),
      .carr_rate    (result_carr_rate),
      .code_rate    (result_code_rate),
      .status       (result_status),
      .entry        (track_entry)
  );

  kg_loop_dump_record u_dump_record (
      .dump     (item[3].dump),
      .taps     (taps_track),
      .tap_shift(tap_shift_track),
      .status   (result_status),
      .entry    (dump_entry)
  );

  assign record_push            = result_stream ? dump_entry : track_entry;

  assign loss_push.channel      = item_channel[3];
  assign loss_push.gen          = item[3].dump.gen;
  assign loss_push.antenna      = item[3].dump.antenna;
  assign loss_push.epoch_sample = result_epoch_sample;
  assign loss_push.carr_rate    = result_carr_rate;
  assign loss_push.code_rate    = result_code_rate;

  // Output queues
  kg_sync_fifo #(
      .WIDTH($bits(update_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_update_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push && item[3].is_dump && result_live),
      .push_ready(update_push_ready),
      .push_data (update_push),
      .pop_valid (update_pop_valid),
      .pop_ready (loop_update.ready),
      .pop_data  (update_pop),
      .level     (update_level)
  );

  assign loop_update.valid        = rst_n && update_pop_valid;
  assign loop_update.lane         = update_pop.lane;
  assign loop_update.slot         = update_pop.slot;
  assign loop_update.gen          = update_pop.gen;
  assign loop_update.apply_sample = update_pop.apply_sample;
  assign loop_update.payload      = update_pop.payload;

  kg_sync_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_record_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push && item[3].is_dump),
      .push_ready(record_push_ready),
      .push_data (record_push),
      .pop_valid (record_pop_valid),
      .pop_ready (track_records.ready),
      .pop_data  (track_records.data),
      .level     (record_level)
  );

  kg_sync_fifo #(
      .WIDTH($bits(loss_event_t)),
      .DEPTH(OUT_DEPTH)
  ) u_loss_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push && item[3].is_dump && result_loss),
      .push_ready(loss_push_ready),
      .push_data (loss_push),
      .pop_valid (loss_pop_valid),
      .pop_ready (loss_events.ready),
      .pop_data  (loss_events.data),
      .level     (loss_level)
  );

  kg_sync_fifo #(
      .WIDTH($bits(sync_req_t)),
      .DEPTH(SYNC_DEPTH)
  ) u_sync_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push && item[3].is_dump && result_request),
      .push_ready(sync_push_ready),
      .push_data (result_sync_req),
      .pop_valid (sync_pop_valid),
      .pop_ready (sync_reqs.ready),
      .pop_data  (sync_reqs.data),
      .level     (sync_level)
  );

  // Keep every port quiet in reset, including the cycle before the first clock edge
  assign track_records.valid = rst_n && record_pop_valid;
  assign loss_events.valid = rst_n && loss_pop_valid;
  assign sync_reqs.valid = rst_n && sync_pop_valid;

  assign update_accepted = loop_update.valid && loop_update.ready;
  assign loss_accepted = loss_events.valid && loss_events.ready;
  assign latency = cycle_count - update_pop.accept_time;

  // Status counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status           <= '0;
      loss_event_pulse <= 1'b0;
      sync_event       <= 1'b0;
    end else begin
      loss_event_pulse <= loss_accepted;
      sync_event       <= push && item[3].is_sync && (result_sync_found || result_sync_failed);
      if (take) status.item_count <= status.item_count + 1'b1;
      if (push && item[3].is_dump && result_stale) status.discard_count <= status.discard_count + 1'b1;
      if (loss_accepted) status.loss_count <= status.loss_count + 1'b1;
      if (push && item[3].is_sync) begin
        status.sync_last <= item[3].sync;
        if (result_sync_found) status.sync_found_count <= status.sync_found_count + 1'b1;
        if (result_sync_failed) status.sync_failed_count <= status.sync_failed_count + 1'b1;
        if (result_sync_stale) status.sync_stale_count <= status.sync_stale_count + 1'b1;
      end
      if (update_accepted) begin
        if (latency > TIME_W'({LATENCY_W{1'b1}})) begin
          status.max_latency <= '1;
        end else if (LATENCY_W'(latency) > status.max_latency) begin
          status.max_latency <= LATENCY_W'(latency);
        end
      end
    end
  end

endmodule
