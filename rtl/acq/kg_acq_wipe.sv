// Coarse carrier wipe

module kg_acq_wipe
  import kg_pkg::*;
  import kg_acq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // pass setup
    input  logic                            restart,
    input  logic signed   [CARR_RATE_W-1:0] rate,
    // snapshot samples
    input  logic                            in_valid,
    input  decim_sample_t                   in_sample,
    // wiped sample, two cycles after the input
    output logic signed   [    WIPED_W-1:0] wiped_i,
    output logic signed   [    WIPED_W-1:0] wiped_q
);

  localparam int LEVEL_W = 3;
  localparam int INDEX_W = 3;

  typedef logic signed [LEVEL_W-1:0] level_t;

  logic [CARR_PHASE_W-1:0] phase;
  logic [INDEX_W-1:0] index;
  level_t level_i;
  level_t level_q;
  level_t lut_cos;
  level_t lut_sin;

  // Advance phase from zero at each pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (restart) begin
      phase <= '0;
    end else if (in_valid) begin
      phase <= phase + CARR_PHASE_W'(rate);
    end
  end

  // Take sample levels and table index
  function automatic level_t sample_level(input logic signed [DECIM_SAMPLE_W-1:0] code);
    return level_t'({code, 1'b1});
  endfunction

  always_ff @(posedge clk) begin
    index   <= phase[CARR_PHASE_W-1-:INDEX_W];
    level_i <= sample_level(in_sample.i);
    level_q <= sample_level(in_sample.q);
  end

  // Look up cos and sin at octant centres
  always_comb begin
    unique case (index)
      3'd0: {lut_cos, lut_sin} = {3'sd2, 3'sd1};
      3'd1: {lut_cos, lut_sin} = {3'sd1, 3'sd2};
      3'd2: {lut_cos, lut_sin} = {-3'sd1, 3'sd2};
      3'd3: {lut_cos, lut_sin} = {-3'sd2, 3'sd1};
      3'd4: {lut_cos, lut_sin} = {-3'sd2, -3'sd1};
      3'd5: {lut_cos, lut_sin} = {-3'sd1, -3'sd2};
      3'd6: {lut_cos, lut_sin} = {3'sd1, -3'sd2};
      default: {lut_cos, lut_sin} = {3'sd2, -3'sd1};
    endcase
  end

  // Multiply by cos minus j sin
  typedef logic signed [WIPED_W-1:0] wiped_t;

  always_ff @(posedge clk) begin
    wiped_i <= wiped_t'(level_i) * wiped_t'(lut_cos) + wiped_t'(level_q) * wiped_t'(lut_sin);
    wiped_q <= wiped_t'(level_q) * wiped_t'(lut_cos) - wiped_t'(level_i) * wiped_t'(lut_sin);
  end

endmodule
