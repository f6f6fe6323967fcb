// Carrier and code loop filters

module kg_loop_filter
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_loop_pkg::*;
#(
    parameter  int ACC_W    = 56,
    localparam int DISC_W   = 16,
    localparam int EPOCHS_W = 4
) (
    input  logic                                  clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Strobes are shared by every update module, and the filter needs only its own coefficients. The SLL
    // widening is applied by the tracking step.
    input  logic          [                 15:0] step,
    input  loop_cfg_t                             cfg,
    input  pullin_widen_t                         widen,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed   [           DISC_W-1:0] pll_error,
    input  logic signed   [           DISC_W-1:0] fll_disc,
    input  logic signed   [           DISC_W-1:0] quotient,
    input  logic                                  fll_on,
    input  logic          [  COEF_W+EPOCHS_W-1:0] freq_coef,
    input  logic          [COEF_W+2*EPOCHS_W-1:0] accel_coef,
    input  logic                                  long_dump,
    input  logic                                  hold,
    input  logic signed   [      CARR_RATE_W-1:0] held_rate,
    input  logic                                  stream,
    input  logic          [      CODE_RATE_W-1:0] stream_code_rate,
    input  logic signed   [            ACC_W-1:0] acc_freq,
    input  logic signed   [            ACC_W-1:0] acc_accel,
    input  logic          [      CODE_RATE_W-1:0] code_base,
    input  logic                                  init,
    input  logic signed   [      CARR_RATE_W-1:0] init_carr_rate,
    input  logic          [      CODE_RATE_W-1:0] init_code_rate,
    output logic signed   [            ACC_W-1:0] acc_freq_next,
    output logic signed   [            ACC_W-1:0] acc_accel_next,
    output logic signed   [      CARR_RATE_W-1:0] carr_rate,
    output logic signed   [    DISC_W+COEF_W+2:0] prop_product,
    output logic          [      CODE_RATE_W-1:0] code_rate,
    output logic          [      CODE_RATE_W-1:0] code_base_init
);

  localparam int PROD_W = DISC_W + COEF_W + 1;
  localparam int FREQ_FRAC_W = 24;
  localparam int ACCEL_SHIFT = 7;
  localparam int PROP_SHIFT = 16;
  localparam int FLL_SHIFT = 8;
  localparam int DLL_SHIFT = 18;
  localparam int AID_GAIN_W = 23;
  localparam int AID_PART_W = 40;
  localparam int AID_SUM_W = 56;
  localparam int HALF_W = ACC_W / 2;
  localparam int SPLIT_W = 12;
  localparam int SCALED_PART_W = DISC_W + SPLIT_W + 8;
  localparam int FREQ_COEF_W = COEF_W + EPOCHS_W + 2 * PULLIN_SHIFT_MAX;
  localparam int FLL_FREQ_COEF_W = COEF_W + PULLIN_SHIFT_MAX;
  localparam int FLL_ACCEL_COEF_W = COEF_W + 2 * PULLIN_SHIFT_MAX;
  localparam logic signed [ACC_W-1:0] RATE_HALF_LSB = ACC_W'(1) <<< (FREQ_FRAC_W - 1);

  // round(2^32 / 1540), carrier to chip rate
  localparam logic signed [AID_GAIN_W-1:0] AID_GAIN = 23'sd2788940;
  localparam logic signed [AID_GAIN_W-1:0] AID_GAIN_UPPER = AID_GAIN >>> SPLIT_W;
  localparam logic signed [AID_GAIN_W-1:0] AID_GAIN_LOWER = AID_GAIN & AID_GAIN_W'((1 << SPLIT_W) - 1);

  logic signed [PROD_W-1:0] pll_prop;
  logic signed [DISC_W-1:0] freq_error;
  logic [FREQ_COEF_W-1:0] freq_coef_scaled;
  logic signed [DISC_W+FREQ_COEF_W-SPLIT_W:0] pll_freq_upper;
  logic signed [DISC_W+SPLIT_W:0] pll_freq_lower;
  logic signed [DISC_W+COEF_W+2*EPOCHS_W-SPLIT_W:0] pll_accel_upper;
  logic signed [DISC_W+SPLIT_W:0] pll_accel_lower;
  logic [FLL_FREQ_COEF_W-1:0] fll_freq_coef;
  logic [FLL_ACCEL_COEF_W-1:0] fll_accel_coef;
  logic signed [DISC_W+FLL_FREQ_COEF_W-SPLIT_W:0] fll_freq_upper;
  logic signed [DISC_W+SPLIT_W:0] fll_freq_lower;
  logic signed [DISC_W+FLL_ACCEL_COEF_W-SPLIT_W:0] fll_accel_upper;
  logic signed [DISC_W+SPLIT_W:0] fll_accel_lower;
  logic signed [SCALED_PART_W-1:0] pll_accel_upper_scaled;
  logic signed [SCALED_PART_W-1:0] pll_accel_lower_scaled;
  logic signed [ACC_W-1:0] freq_step;
  logic signed [ACC_W-1:0] accel_step;
  logic signed [ACC_W-1:0] freq_partial;
  logic signed [AID_PART_W-1:0] aid_high_upper;
  logic signed [AID_PART_W-1:0] aid_high_lower;
  logic signed [AID_PART_W-1:0] aid_low_upper;
  logic signed [AID_PART_W-1:0] aid_low_lower;
  logic signed [CODE_RATE_W-1:0] aid;
  logic signed [PROD_W-1:0] dll_product;
  logic signed [ACC_W-1:0] fll_freq_wide;
  logic signed [ACC_W-1:0] fll_accel_wide;
  logic signed [AID_SUM_W-1:0] aid_sum;
  logic [HALF_W:0] accel_low;
  logic [HALF_W:0] freq_low;
  logic [HALF_W:0] freq_total_low;
  logic signed [ACC_W-1:0] accel_into_freq;
  logic signed [CARR_RATE_W-1:0] aid_rate;
  logic signed [CARR_RATE_W-1:0] rate_next;
  logic [HALF_W:0] rate_low;
  logic aid_bypass;
  logic signed [CARR_RATE_W-1:0] aid_bypass_rate;
  logic [CODE_RATE_W-1:0] code_base_source;
  logic signed [ACC_W-1:0] prop_term;
  logic signed [SCALED_PART_W-1:0] pll_accel_upper_wide;
  logic signed [SCALED_PART_W-1:0] pll_accel_lower_wide;
  logic [PULLIN_SHIFT_W-1:0] wide_shift;
  logic [PULLIN_DLL_SHIFT_W-1:0] dll_left_shift;
  logic [CODE_RATE_W-1:0] code_aided;

  assign fll_freq_wide = (ACC_W'(fll_freq_upper) <<< SPLIT_W) + ACC_W'(fll_freq_lower);
  assign fll_accel_wide = (ACC_W'(fll_accel_upper) <<< SPLIT_W) + ACC_W'(fll_accel_lower);
  assign aid_sum = (AID_SUM_W'(aid_high_upper) <<< (16 + SPLIT_W)) + (AID_SUM_W'(aid_high_lower) <<< 16) +
      (AID_SUM_W'(aid_low_upper) <<< SPLIT_W) + AID_SUM_W'(aid_low_lower);
  assign accel_into_freq = acc_accel_next >>> ACCEL_SHIFT;

  // Add the proportional path before rounding, because two truncations leave a dead band in a narrow loop.
  // The low half of the sum is formed a step early, so only the high half and its carry remain here.
  assign rate_next = hold ? held_rate : CARR_RATE_W'({
    acc_freq_next[ACC_W-1:HALF_W] + prop_term[ACC_W-1:HALF_W] + HALF_W'(rate_low[HALF_W]),
    rate_low[HALF_W-1:FREQ_FRAC_W]
  });

  assign wide_shift = widen.pll;
  assign pll_accel_upper_wide = SCALED_PART_W'(pll_accel_upper);
  assign pll_accel_lower_wide = SCALED_PART_W'(pll_accel_lower);

  always_ff @(posedge clk) begin
    // Widen FLL coefficients early in pull-in
    if (step[3]) begin
      fll_freq_coef  <= FLL_FREQ_COEF_W'(cfg.fll_k1) << wide_shift;
      fll_accel_coef <= FLL_ACCEL_COEF_W'(cfg.fll_k2) << (2 * wide_shift);
    end

    // Scale the frequency coefficient to 10 ms dumps, or widen it early in pull-in. The product is
    // formed a step later from a copy of the error, which keeps the shift off the multiplier.
    if (step[3]) begin
      freq_error <= pll_error;
      freq_coef_scaled <= long_dump ? (FREQ_COEF_W'(freq_coef) << 3) + (FREQ_COEF_W'(freq_coef) << 1) :
          FREQ_COEF_W'(freq_coef) << (2 * wide_shift);
    end

    // Multiply PLL error, with coefficients already scaled by the coherent epochs. The acceleration
    // product is taken in two parts, because the full width misses the clock, and summed in the next step.
    if (step[3]) begin
      pll_prop        <= pll_error * $signed({1'b0, cfg.pll_k1});
      pll_accel_upper <= pll_error * $signed({1'b0, accel_coef[COEF_W+2*EPOCHS_W-1:SPLIT_W]});
      pll_accel_lower <= pll_error * $signed({1'b0, accel_coef[SPLIT_W-1:0]});
    end

    // Multiply the scaled frequency coefficient in two parts
    if (step[4]) begin
      pll_freq_upper <= freq_error * $signed({1'b0, freq_coef_scaled[FREQ_COEF_W-1:SPLIT_W]});
      pll_freq_lower <= freq_error * $signed({1'b0, freq_coef_scaled[SPLIT_W-1:0]});
    end

    // Scale the PLL acceleration to 10 ms dumps, or widen it early in pull-in. The two acceleration parts
    // are scaled apart and joined in the next step, so that the join and the scaling are not in one cycle.
    if (step[4]) begin
      pll_accel_upper_scaled <= long_dump ? (pll_accel_upper_wide <<< 6) + (pll_accel_upper_wide <<< 5) +
          (pll_accel_upper_wide <<< 2) : pll_accel_upper_wide <<< (3 * wide_shift);
      pll_accel_lower_scaled <= long_dump ? (pll_accel_lower_wide <<< 6) + (pll_accel_lower_wide <<< 5) +
          (pll_accel_lower_wide <<< 2) : pll_accel_lower_wide <<< (3 * wide_shift);
      prop_term <= (ACC_W'(pll_prop) <<< (FREQ_FRAC_W - PROP_SHIFT + 32'(wide_shift))) + RATE_HALF_LSB;
      prop_product <= (DISC_W + COEF_W + 3)'(pll_prop) <<< wide_shift;
      dll_left_shift <= widen.dll;
    end

    // Multiply FLL error in two parts of each widened coefficient, like the PLL products, because the full
    // width misses the clock. The parts are summed with the PLL terms in the next step.
    if (step[4]) begin
      if (fll_on) begin
        fll_freq_upper  <= fll_disc * $signed({1'b0, fll_freq_coef[FLL_FREQ_COEF_W-1:SPLIT_W]});
        fll_freq_lower  <= fll_disc * $signed({1'b0, fll_freq_coef[SPLIT_W-1:0]});
        fll_accel_upper <= fll_disc * $signed({1'b0, fll_accel_coef[FLL_ACCEL_COEF_W-1:SPLIT_W]});
        fll_accel_lower <= fll_disc * $signed({1'b0, fll_accel_coef[SPLIT_W-1:0]});
      end else begin
        fll_freq_upper  <= '0;
        fll_freq_lower  <= '0;
        fll_accel_upper <= '0;
        fll_accel_lower <= '0;
      end
    end

    // Sum the integrator inputs
    if (step[5]) begin
      freq_step <= (ACC_W'(pll_freq_upper) <<< SPLIT_W) + ACC_W'(pll_freq_lower) + (fll_freq_wide <<< FLL_SHIFT);
      accel_step <= (ACC_W'(pll_accel_upper_scaled) <<< SPLIT_W) + ACC_W'(pll_accel_lower_scaled) +
          (fll_accel_wide <<< FLL_SHIFT);
    end

    // Integrate acceleration, low half then high half
    if (step[6]) begin
      accel_low <= {1'b0, acc_accel[HALF_W-1:0]} + {1'b0, accel_step[HALF_W-1:0]};
      freq_low  <= {1'b0, acc_freq[HALF_W-1:0]} + {1'b0, freq_step[HALF_W-1:0]};
    end

    if (step[7]) begin
      acc_accel_next <= {
        acc_accel[ACC_W-1:HALF_W] + accel_step[ACC_W-1:HALF_W] + HALF_W'(accel_low[HALF_W]),
        accel_low[HALF_W-1:0]
      };
      if (hold) acc_accel_next <= acc_accel;
      freq_partial <= {
        acc_freq[ACC_W-1:HALF_W] + freq_step[ACC_W-1:HALF_W] + HALF_W'(freq_low[HALF_W]),
        freq_low[HALF_W-1:0]
      };
    end

    // Integrate frequency in two halves
    if (step[8]) begin
      freq_total_low <= {1'b0, freq_partial[HALF_W-1:0]} + {1'b0, accel_into_freq[HALF_W-1:0]};
    end

    if (step[9]) begin
      acc_freq_next <= {
        freq_partial[ACC_W-1:HALF_W] + accel_into_freq[ACC_W-1:HALF_W] + HALF_W'(freq_total_low[HALF_W]),
        freq_total_low[HALF_W-1:0]
      };
      if (hold) acc_freq_next <= acc_freq;
    end

    // Add the low half of the rounded rate, which a hold replaces anyway
    if (step[9]) begin
      rate_low <= {1'b0, freq_total_low[HALF_W-1:0]} + {1'b0, prop_term[HALF_W-1:0]};
    end

    // Choose the aiding rate of a new channel or a hold ahead of the sum
    if (step[9]) begin
      aid_bypass      <= init || hold;
      aid_bypass_rate <= init ? init_carr_rate : held_rate;
    end

    // Keep a copy of the new rate, or the command's rate for a new channel, for the aiding. The
    // command does not change within a beat, and the choice of it fanned out to every product bit.
    if (step[10]) begin
      carr_rate <= rate_next;
      aid_rate  <= aid_bypass ? aid_bypass_rate : rate_next;
    end

    // Carrier aiding in two halves, each by two parts of the gain
    if (step[11]) begin
      aid_high_upper <= AID_PART_W'($signed(aid_rate[31:16])) * AID_GAIN_UPPER;
      aid_high_lower <= AID_PART_W'($signed(aid_rate[31:16])) * AID_GAIN_LOWER;
      aid_low_upper  <= AID_PART_W'($signed({1'b0, aid_rate[15:0]})) * AID_GAIN_UPPER;
      aid_low_lower  <= AID_PART_W'($signed({1'b0, aid_rate[15:0]})) * AID_GAIN_LOWER;
    end

    if (step[12]) begin
      aid <= CODE_RATE_W'(aid_sum >>> 32);
    end

    // Code base of a new channel, or under host rates. The source is chosen a step early, because the
    // command decode ahead of the subtract missed the clock in the full build.
    if (step[12]) begin
      code_base_source <= init ? init_code_rate : stream_code_rate;
    end

    if (step[13]) begin
      code_base_init <= code_base_source - CODE_RATE_W'(aid);
    end

    // Multiply DLL error as the divider delivers it, and add the aiding to the base
    if (step[13]) begin
      dll_product <= quotient * $signed({1'b0, cfg.dll_k1});
      code_aided  <= code_base + CODE_RATE_W'(aid);
    end

    // Form the code rate. A pull-in dump widens the DLL after the fixed shift, because a variable shift of
    // the product keeps its low bits and slows the multiplier.
    if (step[14]) begin
      code_rate <= code_aided + (CODE_RATE_W'(dll_product >>> DLL_SHIFT) << dll_left_shift);
      if (stream) code_rate <= stream_code_rate;
    end
  end

endmodule
