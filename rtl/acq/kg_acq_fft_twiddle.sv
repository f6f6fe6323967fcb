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

  localparam int MAGNITUDES = 5;
  localparam int PICK_W = $clog2(MAGNITUDES);
  localparam int PICKS = 1 << PICK_W;

  typedef logic [PICK_W-1:0] magnitude_t;

  // Twiddle parts differ only in sign among these magnitudes
  localparam logic signed [TWIDDLE_W-1:0] MAGNITUDE[MAGNITUDES] = '{
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0
  };

  function automatic magnitude_t magnitude_of(input logic signed [TWIDDLE_W-1:0] value);
    for (int index = 0; index < MAGNITUDES - 1; index++) begin
      if (value == MAGNITUDE[index] || value == -MAGNITUDE[index]) return magnitude_t'(index);
    end
    return magnitude_t'(MAGNITUDES - 1);
  endfunction

  function automatic bit magnitude_used(input magnitude_t index);
    for (int position = 0; position < HALF; position++) begin
      if (magnitude_of(COS_TABLE[position*STEP]) == index) return 1'b1;
      if (magnitude_of(SIN_TABLE[position*STEP]) == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [2:0] exponent;
  logic rotate;

  // Select the exponent of the difference half
  always_comb begin
    rotate   = (int'(in_pos) % (2 * HALF)) >= HALF;
    exponent = 3'((int'(in_pos) % HALF) * STEP);
  end

  if (HALF > 2) begin : g_multiply

    typedef logic signed [PRODUCT_W:0] product_t;

    logic signed [TWIDDLE_W-1:0] w_re;
    logic signed [TWIDDLE_W-1:0] w_im;
    product_t scaled_re[PICKS];
    product_t scaled_im[PICKS];
    magnitude_t pick_re_of_re;
    magnitude_t pick_re_of_im;
    magnitude_t pick_im_of_re;
    magnitude_t pick_im_of_im;
    logic negate_re_of_re;
    logic negate_re_of_im;
    logic negate_im_of_re;
    logic negate_im_of_im;
    logic [3:0] operand_pos;
    logic [TAG_W-1:0] operand_tag;
    logic operand_valid;
    product_t re_re;
    product_t im_im;
    product_t re_im;
    product_t im_re;
    product_t sum_re;
    product_t sum_im;
    logic [3:0] pos_q;
    logic [TAG_W-1:0] tag_q;
    logic valid_q;

    assign w_re = rotate ? COS_TABLE[exponent] : COS_TABLE[0];
    assign w_im = rotate ? SIN_TABLE[exponent] : SIN_TABLE[0];

    // Scale both operands by every magnitude this stage uses. The twiddle is only picked in the
    // next cycle, because a multiplier with the twiddle as an operand misses the clock.
    for (genvar index = 0; index < MAGNITUDES; index++) begin : g_scale
      if (magnitude_used(magnitude_t'(index)) && MAGNITUDE[index] != 0) begin : g_used
        always_ff @(posedge clk) begin
          scaled_re[index] <= product_t'(in_re) * product_t'(MAGNITUDE[index]);
          scaled_im[index] <= product_t'(in_im) * product_t'(MAGNITUDE[index]);
        end
      end else begin : g_unused
        assign scaled_re[index] = '0;
        assign scaled_im[index] = '0;
      end
    end

    // Fill the picks that no twiddle makes with zero, so that every pick reads a defined product
    for (genvar index = MAGNITUDES; index < PICKS; index++) begin : g_spare
      assign scaled_re[index] = '0;
      assign scaled_im[index] = '0;
    end

    // Register the twiddle choice, one set per product to split the fan-out
    always_ff @(posedge clk) begin
      pick_re_of_re   <= magnitude_of(w_re);
      pick_re_of_im   <= magnitude_of(w_re);
      pick_im_of_re   <= magnitude_of(w_im);
      pick_im_of_im   <= magnitude_of(w_im);
      negate_re_of_re <= w_re < 0;
      negate_re_of_im <= w_re < 0;
      negate_im_of_re <= w_im < 0;
      negate_im_of_im <= w_im < 0;
      operand_pos     <= in_pos;
      operand_tag     <= in_tag;
    end

    // Pick and sign each product
    always_ff @(posedge clk) begin
      re_re <= negate_re_of_re ? -scaled_re[pick_re_of_re] : scaled_re[pick_re_of_re];
      im_im <= negate_im_of_im ? -scaled_im[pick_im_of_im] : scaled_im[pick_im_of_im];
      re_im <= negate_im_of_re ? -scaled_re[pick_im_of_re] : scaled_re[pick_im_of_re];
      im_re <= negate_re_of_im ? -scaled_im[pick_re_of_im] : scaled_im[pick_re_of_im];
      pos_q <= operand_pos;
      tag_q <= operand_tag;
    end

    // Combine and round half up
    assign sum_re = re_re - im_im + product_t'(1 <<< (FRAC_W - 1));
    assign sum_im = re_im + im_re + product_t'(1 <<< (FRAC_W - 1));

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
