// 1PPS output and time-mark capture

module kg_timing
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           kg_slot_if.sink    slot,
    input  logic              time_mark_in,
    output logic              pps_out,
    input  pps_cfg_t          pps_cfg,
    output pps_status_t       pps_status,
    output time_mark_status_t time_mark_status,
    output logic              time_mark_event,
    output logic              pps_event
);

  localparam int CYCLE_W = CYCLE_IN_SLOT_W;
  localparam int CORR_W = 16;
  localparam int LOW_W = SAMPLE_N_W / 2;
  localparam int HIGH_W = SAMPLE_N_W - LOW_W;
  localparam int RECIP_SHIFT = 16;
  localparam int RECIP = ((1 << RECIP_SHIFT) + CYCLES_PER_SAMPLE - 1) / CYCLES_PER_SAMPLE;

  typedef enum logic [2:0] {
    PPS_OFF      = 3'd0,
    PPS_START    = 3'd1,
    PPS_ARMED    = 3'd2,
    PPS_HIGH     = 3'd3,
    PPS_SCHEDULE = 3'd4,
    PPS_SUM      = 3'd5,
    PPS_STEP     = 3'd6,
    PPS_DONE     = 3'd7
  } pps_state_e;

  typedef struct packed {
    sample_n_t          first_sample;
    logic [CYCLE_W-1:0] cycle;
    logic [31:0]        period;
  } steer_t;

  typedef struct packed {
    sample_n_t          sample_n;
    logic [CYCLE_W-1:0] cycle;
  } stamp_t;

  pps_state_e state;
  logic enable_seen;
  logic steer_pending;
  steer_t pending;

  // Active schedule
  logic [31:0] period;
  logic signed [CORR_W-1:0] step_samples;
  logic [CYCLE_W-1:0] step_cycles;
  stamp_t next_pulse;
  stamp_t last_pulse;
  logic fire;
  logic [15:0] width_left;
  sample_n_t period_samples;
  sample_n_t step_extended;
  logic [LOW_W+1:0] low_sum;
  logic [HIGH_W-1:0] high_addend;
  logic [CYCLE_W:0] cycle_sum;
  logic cycle_carry;
  sample_n_t pending_limit;
  sample_n_t limit_lead;
  sample_n_t first_lead;
  logic pending_ahead;

  // Split a correction into whole samples and cycles
  logic normalize_start;
  logic [2:0] normalize_valid;
  logic signed [CORR_W-1:0] normalize_in[3];
  logic signed [CORR_W-1:0] quotient_estimate;
  logic signed [CORR_W:0] remainder_estimate;
  logic signed [CORR_W-1:0] normalized_samples;
  logic [CYCLE_W-1:0] normalized_cycles;
  logic normalize_busy;
  logic signed [CORR_W+17:0] reciprocal_product;

  assign reciprocal_product = normalize_in[0] * $signed({1'b0, 17'(RECIP)});

  always_ff @(posedge clk) begin
    if (!rst_n) normalize_valid <= '0;
    else normalize_valid <= {normalize_valid[1:0], normalize_start};
  end

  always_ff @(posedge clk) begin

    // Estimate the quotient by a constant reciprocal
    if (normalize_start) normalize_in[0] <= pps_cfg.correction;
    if (normalize_valid[0]) begin
      normalize_in[1]   <= normalize_in[0];
      quotient_estimate <= CORR_W'(reciprocal_product >>> RECIP_SHIFT);
    end

    // Form the remainder of the estimate
    if (normalize_valid[1]) begin
      normalize_in[2] <= normalize_in[1];
      remainder_estimate <= (CORR_W + 1)'(normalize_in[1]) - (CORR_W + 1)'(quotient_estimate * CYCLES_PER_SAMPLE);
      normalized_samples <= quotient_estimate;
    end

    // Bring the remainder into 0 to cycles per sample - 1
    if (normalize_valid[2]) begin
      if (remainder_estimate < 0) begin
        normalized_samples <= normalized_samples - 1'b1;
        normalized_cycles  <= CYCLE_W'(remainder_estimate + (CORR_W + 1)'(CYCLES_PER_SAMPLE));
      end else if (remainder_estimate >= (CORR_W + 1)'(CYCLES_PER_SAMPLE)) begin
        normalized_samples <= normalized_samples + 1'b1;
        normalized_cycles  <= CYCLE_W'(remainder_estimate - (CORR_W + 1)'(CYCLES_PER_SAMPLE));
      end else begin
        normalized_cycles <= CYCLE_W'(remainder_estimate);
      end
    end
  end

  assign normalize_busy  = normalize_start || (|normalize_valid);

  // Take settings at enable and at each steer write
  assign normalize_start = pps_cfg.enable && (!enable_seen || pps_cfg.steer_write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen   <= 1'b0;
      steer_pending <= 1'b0;
    end else begin
      enable_seen <= pps_cfg.enable;
      if (!pps_cfg.enable) steer_pending <= 1'b0;
      else if (normalize_start) steer_pending <= 1'b1;
      else if ((state == PPS_START || state == PPS_SCHEDULE) && !normalize_busy)
        steer_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (normalize_start) begin
      pending.first_sample <= pps_cfg.first_sample;
      pending.cycle        <= pps_cfg.cycle;
      pending.period       <= pps_cfg.period;
    end
  end

  // Take two samples off the held time
  always_ff @(posedge clk) begin
    if (normalize_valid[0]) pending_limit <= pending.first_sample - SAMPLE_N_W'(2);
  end

  // Pulse schedule
  assign fire = pps_cfg.enable && (state == PPS_ARMED) && (slot.sample_n == next_pulse.sample_n) && (slot.cycle == next_pulse.cycle);

  // A written time counts only when it lies 2 to 2^47 - 1 samples after the pulse end, modulo the
  // counter. Two subtracts side by side give the bounds, each with the depth of one compare
  assign limit_lead = pending_limit - slot.sample_n;
  assign first_lead = pending.first_sample - slot.sample_n;
  assign pending_ahead = !limit_lead[SAMPLE_N_W-1] && !first_lead[SAMPLE_N_W-1];

  assign cycle_sum = {1'b0, last_pulse.cycle} + {1'b0, step_cycles};
  assign cycle_carry = (cycle_sum >= (CYCLE_W + 1)'(CYCLES_PER_SAMPLE));

  assign period_samples = SAMPLE_N_W'(period);
  assign step_extended = {{(SAMPLE_N_W - CORR_W) {step_samples[CORR_W-1]}}, step_samples};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PPS_OFF;
    end else if (!pps_cfg.enable) begin
      state <= PPS_OFF;
    end else begin
      case (state)
        PPS_OFF:   state <= PPS_START;
        PPS_START: if (!normalize_busy) state <= PPS_ARMED;
        PPS_ARMED: begin
          if (fire) state <= (pps_cfg.width == '0) ? PPS_SCHEDULE : PPS_HIGH;
        end
        PPS_HIGH:  if (width_left == 16'd1) state <= PPS_SCHEDULE;
        PPS_SCHEDULE: begin
          if (!normalize_busy) begin
            if (steer_pending && pending_ahead) state <= PPS_ARMED;
            else if (steer_pending ? (pending.period == '0) : (period == '0)) state <= PPS_DONE;
            else state <= PPS_SUM;
          end
        end
        PPS_SUM:   state <= PPS_STEP;
        PPS_STEP:  state <= PPS_ARMED;
        PPS_DONE:  if (steer_pending && !normalize_busy) state <= PPS_SCHEDULE;
        default:   state <= PPS_OFF;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period       <= '0;
      step_samples <= '0;
      step_cycles  <= '0;
      next_pulse   <= '0;
      last_pulse   <= '0;
      low_sum      <= '0;
      high_addend  <= '0;
    end else begin
      case (state)
        PPS_START: begin
          if (!normalize_busy) begin
            period              <= pending.period;
            step_samples        <= normalized_samples;
            step_cycles         <= normalized_cycles;
            next_pulse.sample_n <= pending.first_sample;
            next_pulse.cycle    <= pending.cycle;
          end
        end
        PPS_ARMED: if (fire) last_pulse <= next_pulse;
        PPS_SCHEDULE: begin
          if (!normalize_busy && steer_pending) begin
            period       <= pending.period;
            step_samples <= normalized_samples;
            step_cycles  <= normalized_cycles;
            if (pending_ahead) begin
              next_pulse.sample_n <= pending.first_sample;
              next_pulse.cycle    <= pending.cycle;
            end
          end
        end
        PPS_STEP: begin
          next_pulse.sample_n <= {
            last_pulse.sample_n[SAMPLE_N_W-1:LOW_W] + high_addend + HIGH_W'(low_sum[LOW_W+1:LOW_W]),
            low_sum[LOW_W-1:0]
          };
          next_pulse.cycle    <= cycle_carry ? CYCLE_W'(cycle_sum - (CYCLE_W + 1)'(CYCLES_PER_SAMPLE)) :
              CYCLE_W'(cycle_sum);
        end
        default:   ;
      endcase

      // Add the low half of the next pulse time in the cycle before the step, and leave the step
      // only the high half, because the whole 48-bit add in one cycle misses the core clock
      low_sum <= {2'b00, last_pulse.sample_n[LOW_W-1:0]} + {2'b00, period_samples[LOW_W-1:0]} +
          {2'b00, step_extended[LOW_W-1:0]} + (LOW_W + 2)'(cycle_carry);
      high_addend <= period_samples[SAMPLE_N_W-1:LOW_W] + step_extended[SAMPLE_N_W-1:LOW_W];
    end
  end

  // Drive the pulse for its width at the set polarity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width_left <= '0;
      pps_out    <= 1'b0;
      pps_event  <= 1'b0;
    end else begin
      pps_event <= fire;
      if (fire) width_left <= pps_cfg.width;
      else if (state == PPS_HIGH) width_left <= width_left - 1'b1;
      if (!pps_cfg.enable) pps_out <= pps_cfg.polarity;
      else if (fire) pps_out <= pps_cfg.polarity ^ (pps_cfg.width != '0);
      else if (state != PPS_HIGH || width_left == 16'd1) pps_out <= pps_cfg.polarity;
    end
  end

  // Report the last pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pps_status <= '0;
    end else if (fire) begin
      pps_status.pps_last_sample <= next_pulse.sample_n;
      pps_status.pps_last_cycle  <= next_pulse.cycle;
      pps_status.pps_count       <= pps_status.pps_count + 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The timing unit follows sample time only
  logic unused_slot;
  assign unused_slot = ^{slot.slot_start, slot.sample};
  /* verilator lint_on UNUSEDSIGNAL */

  // Synchronize the time mark
  logic   mark_sync;
  logic   mark_last;
  logic   mark_rise;
  stamp_t stamp_1;
  stamp_t stamp_2;

  kg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_mark_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (time_mark_in),
      .q    (mark_sync)
  );

  assign mark_rise = mark_sync && !mark_last;

  // Keep the stamps of the last two cycles to undo the synchronizer delay
  always_ff @(posedge clk) begin
    stamp_1 <= '{slot.sample_n, slot.cycle};
    stamp_2 <= stamp_1;
  end

  // Hold the first mark until the host acknowledges it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_last        <= 1'b0;
      time_mark_status <= '0;
      time_mark_event  <= 1'b0;
    end else begin
      mark_last       <= mark_sync;
      time_mark_event <= mark_rise;
      if (mark_rise) time_mark_status.count <= time_mark_status.count + 1'b1;
      if (mark_rise && (!time_mark_status.pending || pps_cfg.time_mark_ack)) begin
        time_mark_status.sample_n <= stamp_2.sample_n;
        time_mark_status.cycle    <= stamp_2.cycle;
        time_mark_status.pending  <= 1'b1;
        time_mark_status.overrun  <= 1'b0;
      end else if (mark_rise) begin
        time_mark_status.overrun <= 1'b1;
      end else if (pps_cfg.time_mark_ack) begin
        time_mark_status.pending <= 1'b0;
        time_mark_status.overrun <= 1'b0;
      end
    end
  end

endmodule
