// DC removal

module kg_fe_dc_remove
  import kg_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic                in_present,
    input  cplx_sample_t        in_sample,
    input  logic                enable,
    input  logic         [ 3:0] shift,
    output logic                out_valid,
    output logic                out_present,
    output cplx_sample_t        out_sample,
    output logic signed  [15:0] estimate_i,
    output logic signed  [15:0] estimate_q
);

  localparam int FRACTION_W = 16;
  localparam int ESTIMATE_W = 24;
  localparam int DIFF_W = ESTIMATE_W + 1;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = (1 <<< (SAMPLE_W - 1)) - 1;

  typedef logic signed [ESTIMATE_W-1:0] estimate_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  estimate_t estimate   [2];
  diff_t     diff       [2];
  diff_t     step       [2];
  logic      diff_valid;
  logic      step_valid;

  localparam int WHOLE_W = ESTIMATE_W - FRACTION_W + 2;

  typedef logic signed [WHOLE_W-1:0] whole_t;

  function automatic logic signed [SAMPLE_W-1:0] subtract(input logic signed [SAMPLE_W-1:0] value,
                                                          input estimate_t level);
    whole_t rounded;
    whole_t result;
    rounded = WHOLE_W'($signed(level[ESTIMATE_W-1:FRACTION_W])) + WHOLE_W'($signed({1'b0, level[FRACTION_W-1]}));
    result  = WHOLE_W'(value) - rounded;
    if (result > WHOLE_W'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (result < -WHOLE_W'(SAMPLE_MAX)) return -SAMPLE_MAX;
    return result[SAMPLE_W-1:0];
  endfunction

  function automatic diff_t error_of(input logic signed [SAMPLE_W-1:0] value, input estimate_t level);
    diff_t scaled;
    scaled = DIFF_W'(value) <<< FRACTION_W;
    return scaled - DIFF_W'(level);
  endfunction

  // Subtract the estimate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_present <= 1'b0;
      out_sample  <= '0;
    end else begin
      out_valid   <= in_valid;
      out_present <= in_present;
      if (in_valid) begin
        if (!in_present) out_sample <= '0;
        else if (!enable) out_sample <= in_sample;
        else begin
          out_sample.i <= subtract(in_sample.i, estimate[0]);
          out_sample.q <= subtract(in_sample.q, estimate[1]);
        end
      end
    end
  end

  // Update the leaky mean over three cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
      step_valid <= 1'b0;
      estimate   <= '{default: '0};
    end else begin
      diff_valid <= in_valid && in_present && enable;
      step_valid <= diff_valid;
      if (!enable) estimate <= '{default: '0};
      else if (step_valid) begin
        estimate[0] <= estimate[0] + step[0][ESTIMATE_W-1:0];
        estimate[1] <= estimate[1] + step[1][ESTIMATE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    diff[0] <= error_of(in_sample.i, estimate[0]);
    diff[1] <= error_of(in_sample.q, estimate[1]);
    step[0] <= diff[0] >>> shift;
    step[1] <= diff[1] >>> shift;
  end

  assign estimate_i = estimate[0][ESTIMATE_W-1-:16];
  assign estimate_q = estimate[1][ESTIMATE_W-1-:16];

endmodule
