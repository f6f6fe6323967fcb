// Notch output requantizer

module kg_fe_requant
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_held,
    input  notch_x_t                        in_c,
    input  cplx_sample_t                    bypass,
    input  logic                            notching,
    input  logic         [NOTCH_GAIN_W-1:0] level,
    input  logic                            gain_override,
    input  logic         [NOTCH_GAIN_W-1:0] gain_value,
    output logic                            out_valid,
    output cplx_sample_t                    out_sample,
    output logic                            out_clipped,
    output logic         [NOTCH_GAIN_W-1:0] gain,
    output logic         [     COUNT_W-1:0] clip_count
);

  localparam int MANTISSA_W = 7;
  localparam int PRODUCT_W = NOTCH_SAMPLE_W + MANTISSA_W + 1;
  localparam int SQUARE_W = 2 * NOTCH_SAMPLE_W - 1;
  localparam int SCALED_W = PRODUCT_W + 16;
  localparam int OUT_SHIFT = 12;
  localparam int LOG_W = 8;
  localparam int EXPONENT_W = NOTCH_EXPONENT_W;
  localparam int CODE_W = NOTCH_GAIN_W + 2;
  localparam int LEVEL_OFFSET = 96;
  localparam int SAMPLE_MAX = (1 <<< (SAMPLE_W - 1)) - 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [CODE_W-1:0] code_t;

  logic        [NOTCH_GAIN_W-1:0] code;
  logic        [  MANTISSA_W-1:0] mantissa;
  product_t                       product_i;
  product_t                       product_q;
  logic        [    SQUARE_W-1:0] square_i;
  logic        [    SQUARE_W-1:0] square_q;
  logic        [             3:0] octave;
  logic                           product_valid;
  logic                           product_live;
  logic                           product_notching;
  logic        [   NOTCH_Q_W-1:0] power;
  logic        [       LOG_W-1:0] power_log;
  logic signed [    SAMPLE_W-1:0] scaled_i;
  logic signed [    SAMPLE_W-1:0] scaled_q;
  logic                           clip_i;
  logic                           clip_q;

  function automatic logic [MANTISSA_W-1:0] mantissa_of(input logic [3:0] index);
    case (index)
      4'd0: return 7'd64;
      4'd1: return 7'd67;
      4'd2: return 7'd70;
      4'd3: return 7'd73;
      4'd4: return 7'd76;
      4'd5: return 7'd79;
      4'd6: return 7'd83;
      4'd7: return 7'd87;
      4'd8: return 7'd91;
      4'd9: return 7'd95;
      4'd10: return 7'd99;
      4'd11: return 7'd103;
      4'd12: return 7'd108;
      4'd13: return 7'd112;
      4'd14: return 7'd117;
      default: return 7'd123;
    endcase
  endfunction

  // Eight times log2 of the power, piecewise linear
  function automatic logic [LOG_W-1:0] log_of(input logic [NOTCH_Q_W-1:0] value);
    logic [NOTCH_Q_W-1:0] floored;
    logic [EXPONENT_W-1:0] exponent;
    logic [2:0] fraction;
    floored  = value < NOTCH_Q_W'(8) ? NOTCH_Q_W'(8) : value;
    // Mask the bits below the floor, which can never be the top bit, to keep the
    // priority encoder short
    exponent = top_bit(NOTCH_POWER_W'({floored[NOTCH_Q_W-1:3], 3'b000}));
    fraction = 3'(floored >> (exponent - EXPONENT_W'(3)));
    return LOG_W'({exponent, 3'b000}) + LOG_W'(fraction);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] saturate(input scaled_t value,
                                                          output logic clipped);
    clipped = value > scaled_t'(SAMPLE_MAX) || value < -scaled_t'(SAMPLE_MAX);
    if (value > scaled_t'(SAMPLE_MAX)) return SAMPLE_W'(SAMPLE_MAX);
    if (value < -scaled_t'(SAMPLE_MAX)) return -SAMPLE_W'(SAMPLE_MAX);
    return value[SAMPLE_W-1:0];
  endfunction

  // Follow the output power with the gain code
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_log <= '0;
      code      <= '0;
    end else begin
      power_log <= log_of(power);
      if (gain_override) code <= gain_value;
      else begin
        code_t target;
        target = code_t'({1'b0, level}) + code_t'(LEVEL_OFFSET) - code_t'({1'b0, power_log});
        if (target < 0) code <= '0;
        else if (target > code_t'(255)) code <= '1;
        else code <= target[NOTCH_GAIN_W-1:0];
      end
    end
  end

  assign mantissa = mantissa_of(code[3:0]);

  // Scale by the mantissa
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid    <= 1'b0;
      product_live     <= 1'b0;
      product_notching <= 1'b0;
      product_i        <= '0;
      product_q        <= '0;
      square_i         <= '0;
      square_q         <= '0;
      octave           <= '0;
      gain             <= '0;
    end else begin
      product_valid <= in_valid;
      if (in_valid) begin
        product_live     <= !in_held;
        product_notching <= notching;
        product_i        <= product_t'(in_c.i) * product_t'({1'b0, mantissa});
        product_q        <= product_t'(in_c.q) * product_t'({1'b0, mantissa});
        square_i         <= SQUARE_W'(in_c.i * in_c.i);
        square_q         <= SQUARE_W'(in_c.q * in_c.q);
        octave           <= code[NOTCH_GAIN_W-1-:4];
        gain             <= code;
      end
    end
  end

  // Shift by the octave, round and saturate
  always_comb begin
    scaled_t shifted_i;
    scaled_t shifted_q;
    shifted_i = ((scaled_t'(product_i) <<< octave) + scaled_t'(1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    shifted_q = ((scaled_t'(product_q) <<< octave) + scaled_t'(1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    scaled_i = saturate(shifted_i, clip_i);
    scaled_q = saturate(shifted_q, clip_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_sample  <= '0;
      out_clipped <= 1'b0;
      clip_count  <= '0;
      power       <= '0;
    end else begin
      out_valid <= product_valid;
      if (product_valid) begin
        out_sample  <= product_notching ? '{i: scaled_i, q: scaled_q} : bypass;
        out_clipped <= product_notching && (clip_i || clip_q);
        if (product_notching && (clip_i || clip_q) && clip_count != '1)
          clip_count <= clip_count + 1'b1;
        if (product_live) begin
          power <= NOTCH_Q_W'(leaky_power(NOTCH_POWER_W'(power),
                                          NOTCH_POWER_W'(square_i) + NOTCH_POWER_W'(square_q)));
        end
      end
    end
  end

endmodule
