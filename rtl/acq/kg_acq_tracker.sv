// Top-four peak tracker

module kg_acq_tracker
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     finish,
    input  logic               [   CODE_PHASE_W-1:0] base_phase,
    input  logic signed        [       COARSE_W-1:0] coarse_bin,
    input  logic               [ACQ_THRESHOLD_W-1:0] t1,
    input  logic               [ACQ_THRESHOLD_W-1:0] t2,
    input  logic                                     cand_valid,
    input  logic               [          HYP_W-1:0] cand_hyp,
    input  logic               [                3:0] cand_bin,
    input  logic               [    ACQ_POWER_W-1:0] cand_sum,
    input  logic               [    ACQ_POWER_W-1:0] cand_lower,
    output logic                                     busy,
           kg_stream_if.source                       peaks
);

  localparam int SUM_W = ACQ_POWER_W + 24;
  localparam int COUNT_W = 32;
  localparam int STEP_W = $clog2(SUM_W + 1);
  localparam int NEAR_CODE = 4;
  localparam int NEAR_DOPPLER = 2;
  localparam int PRODUCT_W = ACQ_POWER_W + ACQ_THRESHOLD_W;
  localparam int HALF_W = ACQ_POWER_W / 2;
  localparam logic [3:0] EDGE_BIN = 4'd8;

  typedef struct packed {
    logic                       valid;
    logic [ACQ_POWER_W-1:0]     power;
    logic [CODE_PHASE_W-1:0]    phase;
    logic signed [COARSE_W-1:0] tile;
    doppler_t                   doppler;
    logic                       edge_bin;
    logic [ACQ_POWER_W-1:0]     lower;
    logic [ACQ_POWER_W-1:0]     upper;
  } entry_t;

  typedef enum logic [2:0] {
    TRACK_RUN,
    TRACK_DIVIDE,
    TRACK_MULTIPLY,
    TRACK_ADD,
    TRACK_COMPARE,
    TRACK_DONE
  } track_state_e;

  track_state_e state;
  entry_t entries[ACQ_NUM_PEAKS];
  entry_t captured[ACQ_NUM_PEAKS];
  entry_t next_entries[ACQ_NUM_PEAKS];
  entry_t candidate;
  logic candidate_valid;
  logic candidate_masked;
  logic [ACQ_NUM_PEAKS-1:0] near;
  logic [ACQ_NUM_PEAKS-1:0] wins;
  logic [SUM_W-1:0] noise_sum;
  logic [COUNT_W-1:0] noise_count;

  // Label the candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
    end else begin
      candidate_valid <= cand_valid && state == TRACK_RUN;
    end
  end

  always_ff @(posedge clk) begin
    logic [CODE_PHASE_W-1:0] phase;
    logic signed [4:0] fine;
    phase = base_phase + CODE_PHASE_W'(cand_hyp);
    fine  = 5'(signed'(cand_bin));
    candidate.valid    <= 1'b1;
    candidate.power    <= cand_sum;
    candidate.phase    <= phase;
    candidate.tile     <= coarse_bin;
    candidate.doppler  <= (doppler_t'(coarse_bin) <<< 4) + doppler_t'(fine);
    candidate.edge_bin <= cand_bin == EDGE_BIN;
    candidate.lower    <= cand_lower;
    candidate.upper    <= '0;
    candidate_masked   <= int'(phase) >= CODE_PHASES;
  end

  // Dopplers are a coarse tile of 16 fine bins plus a fine bin of -8 to 7, so every difference between
  // two of them fits in a short word. The comparisons are made there, against fixed bands, because the
  // full-width difference and its magnitude took two carry chains ahead of the entry update.
  localparam int DOPPLER_STEP_W = COARSE_W + 6;

  typedef logic signed [DOPPLER_STEP_W-1:0] doppler_step_t;

  function automatic logic in_band(doppler_step_t step, int centre);
    return step >= doppler_step_t'(centre - NEAR_DOPPLER) && step <= doppler_step_t'(centre + NEAR_DOPPLER);
  endfunction

  // Compare the candidate with every entry
  always_comb begin
    for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
      logic signed [CODE_PHASE_W:0] code_step;
      doppler_step_t doppler_step;
      logic close_code;
      logic close_doppler;

      // Compare the code step with fixed bounds in place of its magnitude
      code_step = signed'({1'b0, candidate.phase}) - signed'({1'b0, entries[slot].phase});
      close_code = (code_step >= -(CODE_PHASE_W + 1)'(NEAR_CODE) && code_step <= (CODE_PHASE_W + 1)'(NEAR_CODE)) ||
          code_step >= (CODE_PHASE_W + 1)'(CODE_PHASES - NEAR_CODE) ||
          code_step <= -(CODE_PHASE_W + 1)'(CODE_PHASES - NEAR_CODE);

      // An edge bin is compared at both of its frequencies, 16k-8 and 16k+8
      doppler_step = doppler_step_t'(candidate.doppler) - doppler_step_t'(entries[slot].doppler);
      close_doppler = in_band(doppler_step, 0) || in_band(doppler_step, ACQ_FINE_BINS) ||
          in_band(doppler_step, -ACQ_FINE_BINS) ||
          (candidate.edge_bin && in_band(doppler_step, -2 * ACQ_FINE_BINS)) ||
          (entries[slot].edge_bin && in_band(doppler_step, 2 * ACQ_FINE_BINS));

      near[slot] = entries[slot].valid && close_doppler && close_code;
      wins[slot] = !entries[slot].valid || candidate.power > entries[slot].power ||
          (candidate.power == entries[slot].power && candidate.tile > entries[slot].tile);

      // Record the upper neighbour of an edge-bin entry
      captured[slot] = entries[slot];
      if (entries[slot].valid && entries[slot].edge_bin && candidate.edge_bin &&
          candidate.phase == entries[slot].phase && candidate.tile == entries[slot].tile + 1) begin
        captured[slot].upper = candidate.power;
      end
    end
  end

  // Replace every near entry the candidate beats, or drop it
  always_comb begin
    logic blocked;
    int kept_before;
    int candidate_slot;
    int target[ACQ_NUM_PEAKS];
    logic kept[ACQ_NUM_PEAKS];

    blocked = 1'b0;
    candidate_slot = 0;
    kept_before = 0;
    for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
      if (near[slot] && !wins[slot]) blocked = 1'b1;
      kept[slot] = entries[slot].valid && !near[slot];
      if (kept[slot] && !wins[slot]) candidate_slot++;
      target[slot] = kept_before + (wins[slot] ? 1 : 0);
      if (kept[slot]) kept_before++;
    end

    next_entries = captured;
    if (!blocked) begin
      for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
        next_entries[slot] = '0;
        if (slot == candidate_slot) next_entries[slot] = candidate;
        for (int from = 0; from < ACQ_NUM_PEAKS; from ++) begin
          if (kept[from] && target[from] == slot) next_entries[slot] = captured[from];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) entries[slot] <= '0;
    end else if (candidate_valid && !candidate_masked) begin
      entries <= next_entries;
    end
  end

  // Sum every unmasked bin for the noise mean. The carry out of the low word reaches the high word
  // a cycle later, which keeps the wide add out of one cycle.
  logic [ACQ_POWER_W-1:0] noise_low;
  logic noise_carry;
  logic [SUM_W-ACQ_POWER_W-1:0] noise_high;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      noise_low   <= '0;
      noise_carry <= 1'b0;
      noise_high  <= '0;
      noise_count <= '0;
    end else begin
      noise_high <= noise_high + (SUM_W - ACQ_POWER_W)'(noise_carry);
      if (candidate_valid && !candidate_masked) begin
        {noise_carry, noise_low} <= {1'b0, noise_low} + {1'b0, candidate.power};
        noise_count <= noise_count + 1'b1;
      end else begin
        noise_carry <= 1'b0;
      end
    end
  end

  assign noise_sum = {noise_high + (SUM_W - ACQ_POWER_W)'(noise_carry), noise_low};

  // Divide by shift and subtract
  logic [SUM_W-1:0] dividend;
  logic [COUNT_W-1:0] remainder;
  logic [COUNT_W:0] trial;
  logic [ACQ_POWER_W-1:0] mean;
  logic [STEP_W-1:0] steps_left;

  assign trial = {remainder, dividend[SUM_W-1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TRACK_RUN;
      steps_left <= '0;
    end else begin
      case (state)
        TRACK_RUN: begin
          if (finish) begin
            state <= TRACK_DIVIDE;
            steps_left <= STEP_W'(SUM_W);
          end
        end
        TRACK_DIVIDE: begin
          steps_left <= steps_left - 1'b1;
          if (steps_left == STEP_W'(1)) state <= TRACK_MULTIPLY;
        end
        TRACK_MULTIPLY: state <= TRACK_ADD;
        TRACK_ADD: state <= TRACK_COMPARE;
        TRACK_COMPARE: state <= TRACK_DONE;
        TRACK_DONE: begin
          if (peaks.ready) state <= TRACK_RUN;
        end
        default: state <= TRACK_RUN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == TRACK_RUN) begin
      dividend  <= noise_sum;
      remainder <= '0;
      mean      <= '0;
    end else if (state == TRACK_DIVIDE) begin
      dividend <= dividend << 1;
      if (noise_count != '0 && trial >= {1'b0, noise_count}) begin
        remainder <= COUNT_W'(trial - {1'b0, noise_count});
        mean      <= {mean[ACQ_POWER_W-2:0], 1'b1};
      end else begin
        remainder <= COUNT_W'(trial);
        mean      <= {mean[ACQ_POWER_W-2:0], 1'b0};
      end
    end
  end

  // Ratio tests
  logic [ACQ_POWER_W-1:0] peak1;
  logic [ACQ_POWER_W-1:0] peak2;
  logic [ACQ_THRESHOLD_W+HALF_W-1:0] peak_low;
  logic [ACQ_THRESHOLD_W+HALF_W-1:0] peak_high;
  logic [PRODUCT_W-1:0] noise_bound;
  logic [PRODUCT_W-1:0] second_bound;
  logic [PRODUCT_W-1:0] scaled_peak;
  logic detected;

  // Take the thresholds from local registers, since the pass register fans out across the back end.
  // They hold still while the tracker is busy, because no pass is taken then.
  logic [ACQ_THRESHOLD_W-1:0] t1_q;
  logic [ACQ_THRESHOLD_W-1:0] t2_q;
  logic [ACQ_POWER_W-1:0] peak2_q;

  assign peak1 = entries[0].valid ? entries[0].power : '0;
  assign peak2 = entries[1].valid ? entries[1].power : '0;
  assign scaled_peak = PRODUCT_W'(peak1) << 8;

  // Take the second peak from a register as well, so its valid choice stays out of the multiply.
  // The entries last change in the first divide step, long before the multiply.
  always_ff @(posedge clk) begin
    t1_q    <= t1;
    t2_q    <= t2;
    peak2_q <= peak2;
  end

  // Form t1 x mean by shift and add while the divider runs, because a 16 x 32 multiply in one cycle
  // misses the core clock. Each quotient bit is in mean[0] a cycle after its step, and only the last
  // 32 make up the mean, so the sum starts in the step with 31 steps left.
  logic accumulate_mean;

  assign accumulate_mean = (state == TRACK_DIVIDE && steps_left <= STEP_W'(ACQ_POWER_W - 1)) ||
      state == TRACK_MULTIPLY;

  always_ff @(posedge clk) begin
    if (state == TRACK_RUN) begin
      noise_bound <= '0;
    end else if (accumulate_mean) begin
      noise_bound <= (noise_bound << 1) + (mean[0] ? PRODUCT_W'(t1_q) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (state == TRACK_MULTIPLY) begin
      peak_low  <= t2_q * peak2_q[HALF_W-1:0];
      peak_high <= t2_q * peak2_q[ACQ_POWER_W-1:HALF_W];
    end
    if (state == TRACK_ADD) begin
      second_bound <= (PRODUCT_W'(peak_high) << HALF_W) + PRODUCT_W'(peak_low);
    end
    if (state == TRACK_COMPARE) begin
      detected <= scaled_peak >= noise_bound && scaled_peak >= second_bound;
    end
  end

  // Report entries with the edge bin resolved
  acq_peaks_t result;

  always_comb begin
    for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
      doppler_t edge_doppler;
      edge_doppler = (doppler_t'(entries[slot].tile) <<< 4) +
          ((entries[slot].upper > entries[slot].lower) ? doppler_t'(8) : -doppler_t'(8));
      if (entries[slot].valid) begin
        result.peaks[slot].power = entries[slot].power;
        result.peaks[slot].code_phase = entries[slot].phase;
        result.peaks[slot].doppler = entries[slot].edge_bin ? edge_doppler : entries[slot].doppler;
      end else begin
        result.peaks[slot] = '0;
      end
    end
    result.noise_mean = mean;
    result.pass       = detected;
  end

  assign peaks.data = result;
  assign peaks.valid = state == TRACK_DONE;
  assign busy = state != TRACK_RUN;

endmodule
