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
  localparam int INDEX_W = 5;
  localparam int TABLE_W = 5;
  localparam int PHASES = 1 << INDEX_W;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [TABLE_W-1:0] table_t;

  // Keep the entry magnitudes within 0.5 dB (amplitude 8, rounded). A tile near 0 Hz sees only a
  // few entries in each millisecond, and a larger spread can let the next tile win.
  localparam table_t COS_TABLE[PHASES] = '{
      8, 8, 7, 6, 5, 4, 2, 1, -1, -2, -4, -5, -6, -7, -8, -8,
      -8, -8, -7, -6, -5, -4, -2, -1, 1, 2, 4, 5, 6, 7, 8, 8
  };
  localparam table_t SIN_TABLE[PHASES] = '{
      1, 2, 4, 5, 6, 7, 8, 8, 8, 8, 7, 6, 5, 4, 2, 1,
      -1, -2, -4, -5, -6, -7, -8, -8, -8, -8, -7, -6, -5, -4, -2, -1
  };

  logic [CARR_PHASE_W-1:0] phase;
  logic [INDEX_W-1:0] index;
  level_t level_i;
  level_t level_q;
  table_t lut_cos;
  table_t lut_sin;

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

  // Take sample levels and look up cos and sin
  function automatic level_t sample_level(input logic signed [DECIM_SAMPLE_W-1:0] code);
    return level_t'({code, 1'b1});
  endfunction

  assign index = phase[CARR_PHASE_W-1-:INDEX_W];

  always_ff @(posedge clk) begin
    lut_cos <= COS_TABLE[index];
    lut_sin <= SIN_TABLE[index];
    level_i <= sample_level(in_sample.i);
    level_q <= sample_level(in_sample.q);
  end

  // Multiply by cos minus j sin
  typedef logic signed [WIPED_W-1:0] wiped_t;

  always_ff @(posedge clk) begin
    wiped_i <= wiped_t'(level_i) * wiped_t'(lut_cos) + wiped_t'(level_q) * wiped_t'(lut_sin);
    wiped_q <= wiped_t'(level_q) * wiped_t'(lut_cos) - wiped_t'(level_i) * wiped_t'(lut_sin);
  end

endmodule
