// FFT twiddle rotation

module kg_acq_fft_twiddle #(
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

  localparam int POINTS = 16;
  localparam int TWIDDLE_W = 16;
  localparam int FRAC_W = 14;
  localparam int PRODUCT_W = DATA_W + TWIDDLE_W;
  localparam int STEP = POINTS / (2 * HALF);

  // Twiddles W^n = cos - j sin, n = 0..7, scaled by 2^14
  localparam logic signed [TWIDDLE_W-1:0] COS_TABLE[8] = '{
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137
  };
  localparam logic signed [TWIDDLE_W-1:0] SIN_TABLE[8] = '{
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137,
      -16'sd11585,
      -16'sd6270
  };

  logic [2:0] exponent;
  logic rotate;

  // Select the exponent of the difference half
  always_comb begin
    rotate   = (int'(in_pos) % (2 * HALF)) >= HALF;
    exponent = 3'((int'(in_pos) % HALF) * STEP);
  end

  if (HALF > 2) begin : g_multiply

    localparam int PART_W = DATA_W + TWIDDLE_W / 2 + 1;

    typedef logic signed [PART_W-1:0] part_t;

    // Twiddle of each product, one register set per product to split the fan-out
    logic signed [TWIDDLE_W-1:0] w_re_of_re;
    logic signed [TWIDDLE_W-1:0] w_im_of_re;
    logic signed [TWIDDLE_W-1:0] w_re_of_im;
    logic signed [TWIDDLE_W-1:0] w_im_of_im;
    logic signed [DATA_W-1:0] operand_re;
    logic signed [DATA_W-1:0] operand_im;
    logic [3:0] operand_pos;
    logic [TAG_W-1:0] operand_tag;
    logic operand_valid;
    part_t re_re_high;
    part_t re_re_low;
    part_t im_im_high;
    part_t im_im_low;
    part_t re_im_high;
    part_t re_im_low;
    part_t im_re_high;
    part_t im_re_low;
    logic signed [PRODUCT_W:0] sum_re;
    logic signed [PRODUCT_W:0] sum_im;
    logic [3:0] pos_q;
    logic [TAG_W-1:0] tag_q;
    logic valid_q;

    function automatic part_t high_part(input logic signed [DATA_W-1:0] value,
                                        input logic signed [TWIDDLE_W/2-1:0] half);
      return part_t'(value) * part_t'(half);
    endfunction

    function automatic part_t low_part(input logic signed [DATA_W-1:0] value,
                                       input logic [TWIDDLE_W/2-1:0] half);
      return part_t'(value) * part_t'($signed({1'b0, half}));
    endfunction

    function automatic logic signed [PRODUCT_W:0] join_parts(input part_t high, input part_t low);
      return ((PRODUCT_W + 1)'(high) <<< (TWIDDLE_W / 2)) + (PRODUCT_W + 1)'(low);
    endfunction

    // Register the operands with their twiddle, so the table lookup stays out of the multiply
    always_ff @(posedge clk) begin
      w_re_of_re  <= rotate ? COS_TABLE[exponent] : COS_TABLE[0];
      w_re_of_im  <= rotate ? COS_TABLE[exponent] : COS_TABLE[0];
      w_im_of_re  <= rotate ? SIN_TABLE[exponent] : SIN_TABLE[0];
      w_im_of_im  <= rotate ? SIN_TABLE[exponent] : SIN_TABLE[0];
      operand_re  <= in_re;
      operand_im  <= in_im;
      operand_pos <= in_pos;
      operand_tag <= in_tag;
    end

    // Multiply by each half of the twiddle
    always_ff @(posedge clk) begin
      re_re_high <= high_part(operand_re, w_re_of_re[TWIDDLE_W-1:TWIDDLE_W/2]);
      re_re_low  <= low_part(operand_re, w_re_of_re[TWIDDLE_W/2-1:0]);
      im_im_high <= high_part(operand_im, w_im_of_im[TWIDDLE_W-1:TWIDDLE_W/2]);
      im_im_low  <= low_part(operand_im, w_im_of_im[TWIDDLE_W/2-1:0]);
      re_im_high <= high_part(operand_re, w_im_of_re[TWIDDLE_W-1:TWIDDLE_W/2]);
      re_im_low  <= low_part(operand_re, w_im_of_re[TWIDDLE_W/2-1:0]);
      im_re_high <= high_part(operand_im, w_re_of_im[TWIDDLE_W-1:TWIDDLE_W/2]);
      im_re_low  <= low_part(operand_im, w_re_of_im[TWIDDLE_W/2-1:0]);
      pos_q      <= operand_pos;
      tag_q      <= operand_tag;
    end

    // Combine and round half up
    assign sum_re = join_parts(
        re_re_high, re_re_low
    ) - join_parts(
        im_im_high, im_im_low
    ) + (1 <<< (FRAC_W - 1));
    assign sum_im = join_parts(
        re_im_high, re_im_low
    ) + join_parts(
        im_re_high, im_re_low
    ) + (1 <<< (FRAC_W - 1));

    always_ff @(posedge clk) begin
      out_re  <= DATA_W'(sum_re >>> FRAC_W);
      out_im  <= DATA_W'(sum_im >>> FRAC_W);
      out_pos <= pos_q;
      out_tag <= tag_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        operand_valid <= 1'b0;
        valid_q       <= 1'b0;
        out_valid     <= 1'b0;
      end else begin
        operand_valid <= in_valid;
        valid_q       <= operand_valid;
        out_valid     <= valid_q;
      end
    end

  end else begin : g_swap

    // Rotate by -j where needed, one register
    always_ff @(posedge clk) begin
      if (rotate && exponent == 3'd4) begin
        out_re <= in_im;
        out_im <= -in_re;
      end else begin
        out_re <= in_re;
        out_im <= in_im;
      end
      out_pos <= in_pos;
      out_tag <= in_tag;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
      end else begin
        out_valid <= in_valid;
      end
    end

  end

endmodule
