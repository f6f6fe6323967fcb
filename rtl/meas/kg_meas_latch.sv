// Measurement epoch latch

module kg_meas_latch
  import kg_pkg::*;
  import kg_csr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           kg_slot_if.sink     slot,
           kg_capture_if.latch capture,
           kg_stream_if.source records,
    input  meas_cfg_t          cfg,
    output meas_status_t       status,
    output logic               epoch_event
);

  localparam int CAPTURE_READ_LATENCY = 2;
  localparam int FIRST_LEAD = 16;
  localparam int ARM_LEAD = 3;
  localparam int ARM_WINDOW = 16;
  localparam int OUT_DEPTH = CAPTURE_READ_LATENCY + 2;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int PERIOD_W = 32;
  localparam int STEP_W = $clog2(SAMPLE_N_W + 1);
  localparam int HALF_N_W = SAMPLE_N_W / 2;
  localparam int READS = NUM_CHANNELS;
  localparam int ANTENNA_SPAN = 1 << ANTENNA_W;

  typedef enum logic [2:0] {
    SCHED_OFF,
    SCHED_CHECK,
    SCHED_BORROW,
    SCHED_ALIGN,
    SCHED_NEGATE,
    SCHED_FINISH,
    SCHED_LOAD,
    SCHED_RUN
  } sched_state_e;

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_ARMED,
    CAP_READ
  } cap_state_e;

  sched_state_e sched_state;
  cap_state_e cap_state;

  sample_n_t now_sample;
  sample_n_t arm_limit;
  sample_n_t window_limit;
  sample_n_t next_epoch;
  sample_n_t following_epoch;
  sample_n_t aligned_epoch;
  sample_n_t reference_sample;
  sample_n_t armed_epoch;
  logic [PERIOD_W-1:0] period;

  sample_n_t dividend;
  logic low_borrow;
  logic low_zero;
  logic high_rest_zero;
  logic difference_sign;
  logic difference_half;
  logic difference_zero;
  logic [PERIOD_W-1:0] remainder;
  logic [PERIOD_W:0] remainder_shifted;
  logic [PERIOD_W:0] remainder_trial;
  logic [PERIOD_W-1:0] remainder_negated;
  logic no_alignment;
  logic remainder_clear;
  logic remainder_step;
  logic remainder_negate;
  logic [STEP_W-1:0] steps_left;

  sample_n_t late_margin;
  sample_n_t far_margin;
  logic epoch_late;
  logic epoch_far;
  logic arm_now;
  logic miss_now;

  logic [CHANNEL_W-1:0] read_count;
  logic [CHANNEL_W-1:0] answer_count;
  lane_t read_lane;
  slot_t read_slot;
  logic read_issue;
  logic [OUT_LEVEL_W-1:0] outstanding;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic out_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reads are issued only with room for every answer, so a push is never refused
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t out_entry;
  meas_record_t record;

  logic slot_start_q;
  logic [ANTENNA_SPAN-1:0] epoch_notch;

  // Track sample time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_sample   <= '0;
      arm_limit    <= SAMPLE_N_W'(ARM_LEAD);
      window_limit <= SAMPLE_N_W'(ARM_WINDOW);
    end else if (slot.slot_start) begin
      now_sample   <= slot.sample_n;
      arm_limit    <= slot.sample_n + SAMPLE_N_W'(ARM_LEAD);
      window_limit <= slot.sample_n + SAMPLE_N_W'(ARM_WINDOW);
    end
  end

  // Decide per scheduled epoch modulo the sample count
  assign late_margin = next_epoch - arm_limit;
  assign far_margin = window_limit - next_epoch;
  assign epoch_far = far_margin[SAMPLE_N_W-1];

  // Let the window win where an epoch near half the count ahead is both far and late, so a start taken
  // up as ahead waits instead of being counted missed
  assign epoch_late = late_margin[SAMPLE_N_W-1] && !epoch_far;

  // Arm no further than the window ahead, because an armed epoch outlives a clear of enable
  assign arm_now = (sched_state == SCHED_RUN) && cfg.enable && (cap_state == CAP_IDLE) && !epoch_late && !epoch_far;
  assign miss_now = (sched_state == SCHED_RUN) && cfg.enable && epoch_late;

  // Step to the next grid point
  assign following_epoch = next_epoch + SAMPLE_N_W'(period);

  // Step the alignment remainder
  assign remainder_shifted = {remainder, dividend[SAMPLE_N_W-1]};
  assign remainder_trial = remainder_shifted - {1'b0, period};
  assign remainder_negated = (remainder == '0) ? '0 : period - remainder;

  // Align only when the reference lies 1 to 2^47 samples after the start. The sign of the joined
  // difference comes from the high half and the low borrow, because the high half is corrected a cycle later
  assign low_zero = dividend[HALF_N_W-1:0] == '0;
  assign high_rest_zero = dividend[SAMPLE_N_W-2:HALF_N_W] == '0;
  assign difference_sign = dividend[SAMPLE_N_W-1] ^ (low_borrow && high_rest_zero);
  assign difference_half = dividend[SAMPLE_N_W-1] && high_rest_zero && low_zero;
  assign difference_zero = !dividend[SAMPLE_N_W-1] && high_rest_zero && low_zero;
  assign no_alignment = difference_zero || (difference_sign && !difference_half);

  // Step the remainder on flags of its own, because the state decode's fan-out missed the clock in
  // front of the remainder's adder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder_clear  <= 1'b0;
      remainder_step   <= 1'b0;
      remainder_negate <= 1'b0;
      remainder        <= '0;
    end else begin
      remainder_clear <= sched_state == SCHED_CHECK;
      remainder_step   <= (sched_state == SCHED_BORROW && !no_alignment) ||
          (sched_state == SCHED_ALIGN && steps_left != STEP_W'(1));
      remainder_negate <= sched_state == SCHED_ALIGN && steps_left == STEP_W'(1);
      if (remainder_step) begin
        remainder <= remainder_trial[PERIOD_W] ? remainder_shifted[PERIOD_W-1:0] : remainder_trial[PERIOD_W-1:0];
      end else if (remainder_negate) begin
        remainder <= remainder_negated;
      end else if (remainder_clear) begin
        remainder <= '0;
      end
    end
  end

  // Schedule epochs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_state <= SCHED_OFF;
      next_epoch <= '0;
      aligned_epoch <= '0;
      reference_sample <= '0;
      period <= '0;
      dividend <= '0;
      low_borrow <= 1'b0;
      steps_left <= '0;
    end else begin
      unique case (sched_state)
        // Take up a schedule only with the latch idle, so an epoch left armed by the last one cannot
        // make its first grid point missed
        SCHED_OFF: begin
          if (cfg.enable && cfg.period != '0 && cap_state == CAP_IDLE) begin
            reference_sample <= now_sample + SAMPLE_N_W'(FIRST_LEAD);
            next_epoch <= cfg.start_sample;
            period <= cfg.period;
            sched_state <= SCHED_CHECK;
          end
        end
        // Subtract the halves, then join them by the borrow a cycle later, as one 48-bit chain missed the clock
        SCHED_CHECK: begin
          {low_borrow, dividend[HALF_N_W-1:0]} <=
              {1'b0, reference_sample[HALF_N_W-1:0]} - {1'b0, next_epoch[HALF_N_W-1:0]};
          dividend[SAMPLE_N_W-1:HALF_N_W] <=
              reference_sample[SAMPLE_N_W-1:HALF_N_W] - next_epoch[SAMPLE_N_W-1:HALF_N_W];
          sched_state <= SCHED_BORROW;
        end
        SCHED_BORROW: begin
          if (no_alignment) begin
            sched_state <= SCHED_RUN;
          end else begin
            dividend[SAMPLE_N_W-1:HALF_N_W] <= dividend[SAMPLE_N_W-1:HALF_N_W] - HALF_N_W'(low_borrow);
            steps_left <= STEP_W'(SAMPLE_N_W);
            sched_state <= SCHED_ALIGN;
          end
        end
        SCHED_ALIGN: begin
          dividend   <= dividend << 1;
          steps_left <= steps_left - 1'b1;
          if (steps_left == STEP_W'(1)) sched_state <= SCHED_NEGATE;
        end
        SCHED_NEGATE: begin
          sched_state <= SCHED_FINISH;
        end
        // Load the aligned epoch a cycle after its sum, so the sum does not share the adder of the run
        SCHED_FINISH: begin
          aligned_epoch <= reference_sample + SAMPLE_N_W'(remainder);
          sched_state   <= SCHED_LOAD;
        end
        SCHED_LOAD: begin
          next_epoch  <= aligned_epoch;
          sched_state <= SCHED_RUN;
        end
        SCHED_RUN: begin
          if (arm_now || miss_now) next_epoch <= following_epoch;
        end
        default: sched_state <= SCHED_OFF;
      endcase

      // Drop the schedule when disabled
      if (!cfg.enable) sched_state <= SCHED_OFF;
    end
  end

  // Issue reads while the output buffer has room
  assign read_issue = (cap_state == CAP_READ) && (read_count != CHANNEL_W'(READS)) &&
      (32'(outstanding) + 32'(out_level) < OUT_DEPTH);

  // Arm, wait for the copy, read back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_state <= CAP_IDLE;
      armed_epoch <= '0;
      read_count <= '0;
      answer_count <= '0;
      read_lane <= '0;
      read_slot <= '0;
      outstanding <= '0;
      capture.req <= 1'b0;
      epoch_event <= 1'b0;
      status <= '0;
    end else begin
      capture.req <= read_issue;
      epoch_event <= 1'b0;

      if (miss_now && status.missed_count != '1) status.missed_count <= status.missed_count + 1'b1;

      unique case (cap_state)
        CAP_IDLE: begin
          if (arm_now) begin
            armed_epoch <= next_epoch;
            cap_state   <= CAP_ARMED;
          end
        end
        CAP_ARMED: begin
          if (capture.done) begin
            epoch_event <= 1'b1;
            status.epoch_count <= status.epoch_count + 1'b1;
            status.last_epoch <= armed_epoch;
            read_count <= '0;
            answer_count <= '0;
            read_lane <= '0;
            read_slot <= '0;
            cap_state <= CAP_READ;
          end
        end
        CAP_READ: begin
          if (read_issue) begin
            read_count <= read_count + 1'b1;
            read_slot  <= read_slot + 1'b1;
            if (read_slot == slot_t'(kg_build_pkg::CHANNELS_PER_LANE - 1))
              read_lane <= read_lane + 1'b1;
          end
          if (read_count == CHANNEL_W'(READS) && outstanding == '0) cap_state <= CAP_IDLE;
        end
        default: cap_state <= CAP_IDLE;
      endcase

      if (capture.rvalid) answer_count <= answer_count + 1'b1;
      outstanding <= outstanding + OUT_LEVEL_W'(read_issue) - OUT_LEVEL_W'(capture.rvalid);
    end
  end

  // Hold the read address with its request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture.lane <= '0;
      capture.slot <= '0;
    end else if (read_issue) begin
      capture.lane <= read_lane;
      capture.slot <= read_slot;
    end
  end

  assign capture.arm = (cap_state == CAP_ARMED);
  assign capture.epoch_sample = armed_epoch;

  // Take the notch flags in the slot of the epoch sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_start_q <= 1'b0;
      epoch_notch  <= '0;
    end else begin
      slot_start_q <= slot.slot_start;
      if (slot_start_q && cap_state == CAP_ARMED && now_sample == armed_epoch) begin
        epoch_notch <= ANTENNA_SPAN'(slot.notch_flag);
      end
    end
  end

  // Format the record
  always_comb begin
    record = '0;
    record.entry_type = ENTRY_TYPE_MEAS;
    record.channel = 8'(answer_count);
    record.gen = capture.state.gen;
    record.flags[FLAG_POLARITY] = capture.state.status.polarity;
    record.flags[FLAG_PLL_LOCK] = capture.state.status.pll_lock;
    record.flags[FLAG_FLL_LOCK] = capture.state.status.fll_lock;
    record.flags[FLAG_CODE_LOCK] = capture.state.status.code_lock;
    record.flags[FLAG_SEC_SYNC] = capture.state.status.sec_sync;
    record.seq_num = '0;
    record.sample_lo = armed_epoch[31:0];
    record.sample_hi = armed_epoch[SAMPLE_N_W-1:32];
    record.ms_idx = capture.state.nco.ms_idx;
    record.track_state = 4'(capture.state.status.state);
    record.antenna = capture.state.antenna;
    record.notch = epoch_notch[capture.state.antenna];
    record.chip_idx = capture.state.nco.chip_idx;
    record.sec_idx = capture.state.nco.sec_idx;
    record.code_frac = capture.state.nco.code_frac;
    record.carr_phase = capture.state.nco.carr_phase;
    record.carr_cycles = capture.state.nco.carr_cycles;
    record.carr_rate = capture.state.nco.carr_rate;
    record.code_rate = capture.state.nco.code_rate;
    record.subc_ofs = capture.state.nco.subc_ofs;
    record.cn0 = capture.state.status.cn0;
  end

  assign out_push  = capture.rvalid && capture.state.active;
  assign out_entry = entry_t'(record);

  // Buffer records toward the DMA
  kg_sync_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_entry),
      .pop_valid (records.valid),
      .pop_ready (records.ready),
      .pop_data  (records.data),
      .level     (out_level)
  );

endmodule
