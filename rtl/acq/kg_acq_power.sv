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
  localparam int HIGH_W = SQUARE_W - LOW_W;
  localparam int STEPS = 3;
  localparam logic [ACQ_POWER_W-1:0] POWER_MAX = '1;

  logic [SQUARE_W-1:0] square_re;
  logic [SQUARE_W-1:0] square_im;
  logic [LOW_W:0] magnitude_low;
  logic [HIGH_W-1:0] square_re_high;
  logic [HIGH_W-1:0] square_im_high;
  logic [SUM_W-1:0] magnitude;
  logic [SUM_W-1:0] shifted;
  logic [ACQ_POWER_W-1:0] power;
  logic [ACQ_POWER_W-1:0] as_is[ACQ_FINE_BINS];
  logic [ACQ_POWER_W-1:0] stored;

  logic valid_line[STEPS];
  logic flip_line[STEPS];
  logic [3:0] bin_line[STEPS];
  logic [HYP_W-1:0] hyp_line[STEPS];

  // Square each rail
  always_ff @(posedge clk) begin
    square_re <= SQUARE_W'(SQUARE_W'(in_re) * SQUARE_W'(in_re));
    square_im <= SQUARE_W'(SQUARE_W'(in_im) * SQUARE_W'(in_im));
  end

  // Add the rails, the low halves first and the high halves with the shift, because one wide add
  // after the squares misses the clock
  always_ff @(posedge clk) begin
    magnitude_low  <= (LOW_W + 1)'(square_re[LOW_W-1:0]) + (LOW_W + 1)'(square_im[LOW_W-1:0]);
    square_re_high <= square_re[SQUARE_W-1:LOW_W];
    square_im_high <= square_im[SQUARE_W-1:LOW_W];
  end

  assign magnitude = {
    (HIGH_W + 1)'(square_re_high) + (HIGH_W + 1)'(square_im_high) + (HIGH_W + 1)'(magnitude_low[LOW_W]),
    magnitude_low[LOW_W-1:0]
  };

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
