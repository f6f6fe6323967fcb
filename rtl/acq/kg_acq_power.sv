// Bin power of both runs

module kg_acq_power
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int DATA_W = 20
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [            4:0] shift,
    input  logic signed [     DATA_W-1:0] in_re,
    input  logic signed [     DATA_W-1:0] in_im,
    input  logic        [            3:0] in_bin,
    input  logic                          in_valid,
    input  logic                          in_flip,
    input  logic        [      HYP_W-1:0] in_hyp,
    output logic                          out_valid,
    output logic                          out_flip,
    output logic        [            3:0] out_bin,
    output logic        [      HYP_W-1:0] out_hyp,
    output logic        [ACQ_POWER_W-1:0] out_power
);

  localparam int SQUARE_W = 2 * DATA_W;
  localparam int SUM_W = SQUARE_W + 1;
  localparam int LOW_W = SQUARE_W / 2;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int SPLIT_W = DATA_W / 2;
  localparam int UPPER_SQUARE_W = SQUARE_W - 2 * SPLIT_W;
  localparam int TERMS = 4;
  localparam int CARRY_W = $clog2(TERMS);
  localparam int STEPS = 3;
  localparam logic [ACQ_POWER_W-1:0] POWER_MAX = '1;

  typedef logic [SUM_W-1:0] sum_t;

  // Rails split into a signed upper part and an unsigned lower part
  logic signed [DATA_W-SPLIT_W-1:0] upper_re;
  logic signed [DATA_W-SPLIT_W-1:0] upper_im;
  logic [SPLIT_W-1:0] lower_re;
  logic [SPLIT_W-1:0] lower_im;
  logic [UPPER_SQUARE_W-1:0] upper_square_re;
  logic [UPPER_SQUARE_W-1:0] upper_square_im;
  logic [2*SPLIT_W-1:0] lower_square_re;
  logic [2*SPLIT_W-1:0] lower_square_im;
  logic signed [DATA_W-1:0] cross_re;
  logic signed [DATA_W-1:0] cross_im;
  sum_t terms[TERMS];
  logic [LOW_W+CARRY_W-1:0] magnitude_low;
  logic [HIGH_W-1:0] term_high[TERMS];
  logic [HIGH_W-1:0] magnitude_high;
  logic [SUM_W-1:0] magnitude;
  logic [SUM_W-1:0] shifted;
  logic [ACQ_POWER_W-1:0] power;
  logic [ACQ_POWER_W-1:0] as_is[ACQ_FINE_BINS];
  logic [ACQ_POWER_W-1:0] stored;

  logic valid_line[STEPS];
  logic flip_line[STEPS];
  logic [3:0] bin_line[STEPS];
  logic [HYP_W-1:0] hyp_line[STEPS];

  assign upper_re = in_re[DATA_W-1:SPLIT_W];
  assign upper_im = in_im[DATA_W-1:SPLIT_W];
  assign lower_re = in_re[SPLIT_W-1:0];
  assign lower_im = in_im[SPLIT_W-1:0];

  // Square each rail in parts, as a full square misses the clock
  always_ff @(posedge clk) begin
    upper_square_re <= UPPER_SQUARE_W'(UPPER_SQUARE_W'(upper_re) * UPPER_SQUARE_W'(upper_re));
    upper_square_im <= UPPER_SQUARE_W'(UPPER_SQUARE_W'(upper_im) * UPPER_SQUARE_W'(upper_im));
    lower_square_re <= (2 * SPLIT_W)'(lower_re) * (2 * SPLIT_W)'(lower_re);
    lower_square_im <= (2 * SPLIT_W)'(lower_im) * (2 * SPLIT_W)'(lower_im);
    cross_re        <= DATA_W'(upper_re) * DATA_W'($signed({1'b0, lower_re}));
    cross_im        <= DATA_W'(upper_im) * DATA_W'($signed({1'b0, lower_im}));
  end

  // Line up the parts, the cross products doubled
  assign terms[0] = sum_t'({upper_square_re, lower_square_re});
  assign terms[1] = sum_t'({upper_square_im, lower_square_im});
  assign terms[2] = sum_t'(cross_re) << (SPLIT_W + 1);
  assign terms[3] = sum_t'(cross_im) << (SPLIT_W + 1);

  // Add the terms, the low halves first and the high halves with the shift, because one wide add
  // misses the clock
  always_ff @(posedge clk) begin
    magnitude_low <= (LOW_W + CARRY_W)'(terms[0][LOW_W-1:0]) + (LOW_W + CARRY_W)'(terms[1][LOW_W-1:0]) +
        (LOW_W + CARRY_W)'(terms[2][LOW_W-1:0]) + (LOW_W + CARRY_W)'(terms[3][LOW_W-1:0]);
    for (int term = 0; term < TERMS; term++) term_high[term] <= terms[term][SUM_W-1:LOW_W];
  end

  assign magnitude_high = term_high[0] + term_high[1] + term_high[2] + term_high[3] +
      HIGH_W'(magnitude_low[LOW_W+CARRY_W-1:LOW_W]);
  assign magnitude = {magnitude_high, magnitude_low[LOW_W-1:0]};

  // Scale by the job shift and saturate
  assign shifted = magnitude >> shift;

  always_ff @(posedge clk) begin
    power <= (|shifted[SUM_W-1:ACQ_POWER_W]) ? POWER_MAX : shifted[ACQ_POWER_W-1:0];
  end

  // Carry the labels alongside
  always_ff @(posedge clk) begin
    flip_line[0] <= in_flip;
    bin_line[0]  <= in_bin;
    hyp_line[0]  <= in_hyp;
    for (int step = 1; step < STEPS; step++) begin
      flip_line[step] <= flip_line[step-1];
      bin_line[step]  <= bin_line[step-1];
      hyp_line[step]  <= hyp_line[step-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int step = 0; step < STEPS; step++) valid_line[step] <= 1'b0;
    end else begin
      valid_line[0] <= in_valid;
      for (int step = 1; step < STEPS; step++) valid_line[step] <= valid_line[step-1];
    end
  end

  // Keep the as-is run and take the larger of the two
  assign stored = as_is[bin_line[STEPS-1]];

  always_ff @(posedge clk) begin
    if (valid_line[STEPS-1] && !flip_line[STEPS-1]) begin
      as_is[bin_line[STEPS-1]] <= power;
    end
  end

  always_ff @(posedge clk) begin
    out_flip  <= flip_line[STEPS-1];
    out_bin   <= bin_line[STEPS-1];
    out_hyp   <= hyp_line[STEPS-1];
    out_power <= (flip_line[STEPS-1] && stored > power) ? stored : power;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_line[STEPS-1];
    end
  end

endmodule
