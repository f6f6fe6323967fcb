// AGC statistics and gain loop

module kg_fe_agc
  import kg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  cplx_sample_t                in_sample,
    input  logic                        enable,
    input  logic         [         4:0] window_log2,
    input  logic         [SAMPLE_W-1:0] level,
    input  logic         [        15:0] target,
    input  logic                        override,
    input  logic         [  GAIN_W-1:0] override_value,
    output logic         [  GAIN_W-1:0] gain,
    output logic         [        31:0] high_count
);

  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(1 << (GAIN_W - 1));
  localparam logic [GAIN_W-1:0] GAIN_MAX = '1;

  typedef logic [SAMPLE_W:0] magnitude_t;

  logic [      31:0] window_count;
  logic [      31:0] window_high;
  logic [      31:0] window_last;
  logic              high;
  logic              window_done;
  logic [GAIN_W-1:0] loop_gain;

  function automatic magnitude_t magnitude(input logic signed [SAMPLE_W-1:0] value);
    return value < 0 ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  // Decode the window length a cycle ahead to keep the shifter off the count path
  always_ff @(posedge clk) begin
    if (!rst_n) window_last <= '0;
    else window_last <= (32'd1 << window_log2) - 32'd1;
  end
  assign high = magnitude(in_sample.i) >= magnitude_t'(level) || magnitude(in_sample.q) >= magnitude_t'(level);

  // Count high samples per window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count <= '0;
      window_high  <= '0;
      window_done  <= 1'b0;
      high_count   <= '0;
    end else begin
      window_done <= 1'b0;
      if (in_valid) begin
        if (window_count >= window_last) begin
          high_count   <= window_high + 32'(high);
          window_count <= '0;
          window_high  <= '0;
          window_done  <= 1'b1;
        end else begin
          window_count <= window_count + 32'd1;
          window_high  <= window_high + 32'(high);
        end
      end
    end
  end

  // Step the gain toward the target
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_gain <= GAIN_RESET;
      gain      <= GAIN_RESET;
    end else begin
      if (window_done && enable && !override) begin
        if (high_count > 32'(target) && loop_gain != '0) loop_gain <= loop_gain - 1'b1;
        else if (high_count < 32'(target) && loop_gain != GAIN_MAX) loop_gain <= loop_gain + 1'b1;
      end
      gain <= override ? override_value : loop_gain;
    end
  end

endmodule
