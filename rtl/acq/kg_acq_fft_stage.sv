// FFT butterfly stage with feedback delay

module kg_acq_fft_stage #(
    parameter int HALF   = 8,
    parameter int DATA_W = 20,
    parameter int TAG_W  = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic signed [DATA_W-1:0] in_re,
    input  logic signed [DATA_W-1:0] in_im,
    input  logic        [       3:0] in_pos,
    input  logic                     in_valid,
    input  logic        [ TAG_W-1:0] in_tag,
    output logic signed [DATA_W-1:0] out_re,
    output logic signed [DATA_W-1:0] out_im,
    output logic        [       3:0] out_pos,
    output logic                     out_valid,
    output logic        [ TAG_W-1:0] out_tag
);

  logic signed [DATA_W-1:0] delay_re[HALF];
  logic signed [DATA_W-1:0] delay_im[HALF];
  logic signed [DATA_W-1:0] head_re;
  logic signed [DATA_W-1:0] head_im;
  logic signed [DATA_W-1:0] push_re;
  logic signed [DATA_W-1:0] push_im;
  logic signed [DATA_W-1:0] next_re;
  logic signed [DATA_W-1:0] next_im;
  logic second_half;
  logic [3:0] pos_line[HALF];
  logic valid_line[HALF];
  logic [TAG_W-1:0] tag_line[HALF];

  assign head_re = delay_re[HALF-1];
  assign head_im = delay_im[HALF-1];
  assign second_half = (int'(in_pos) % (2 * HALF)) >= HALF;

  // Pick butterfly sum or stored difference
  always_comb begin
    if (second_half) begin
      next_re = head_re + in_re;
      next_im = head_im + in_im;
      push_re = head_re - in_re;
      push_im = head_im - in_im;
    end else begin
      next_re = head_re;
      next_im = head_im;
      push_re = in_re;
      push_im = in_im;
    end
  end

  // Shift the feedback delay every cycle
  always_ff @(posedge clk) begin
    delay_re[0] <= push_re;
    delay_im[0] <= push_im;
    for (int stage = 1; stage < HALF; stage++) begin
      delay_re[stage] <= delay_re[stage-1];
      delay_im[stage] <= delay_im[stage-1];
    end
    out_re <= next_re;
    out_im <= next_im;
  end

  // Delay position and tag to match the data
  always_ff @(posedge clk) begin
    pos_line[0] <= in_pos;
    tag_line[0] <= in_tag;
    for (int stage = 1; stage < HALF; stage++) begin
      pos_line[stage] <= pos_line[stage-1];
      tag_line[stage] <= tag_line[stage-1];
    end
    out_pos <= pos_line[HALF-1];
    out_tag <= tag_line[HALF-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < HALF; stage++) valid_line[stage] <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_line[0] <= in_valid;
      for (int stage = 1; stage < HALF; stage++) valid_line[stage] <= valid_line[stage-1];
      out_valid <= valid_line[HALF-1];
    end
  end

endmodule
