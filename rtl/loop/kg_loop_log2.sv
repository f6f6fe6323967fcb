// Base-2 logarithm by leading one and table

module kg_loop_log2 #(
    parameter  int IN_W  = 36,
    localparam int OUT_W = 16
) (
    input  logic [ IN_W-1:0] value,
    output logic [OUT_W-1:0] log2_value
);

  localparam int MANT_W = 6;
  localparam int FRAC_W = 10;
  localparam int EXP_W = $clog2(IN_W);

  // round(1024 * log2(1 + f / 64))
  localparam logic [FRAC_W-1:0] LOG2_TABLE[2**MANT_W] = '{
      10'd0,
      10'd23,
      10'd45,
      10'd68,
      10'd90,
      10'd111,
      10'd132,
      10'd153,
      10'd174,
      10'd194,
      10'd214,
      10'd234,
      10'd254,
      10'd273,
      10'd292,
      10'd311,
      10'd330,
      10'd348,
      10'd366,
      10'd384,
      10'd402,
      10'd419,
      10'd436,
      10'd454,
      10'd470,
      10'd487,
      10'd504,
      10'd520,
      10'd536,
      10'd552,
      10'd568,
      10'd584,
      10'd599,
      10'd614,
      10'd629,
      10'd644,
      10'd659,
      10'd674,
      10'd689,
      10'd703,
      10'd717,
      10'd731,
      10'd745,
      10'd759,
      10'd773,
      10'd787,
      10'd800,
      10'd813,
      10'd827,
      10'd840,
      10'd853,
      10'd866,
      10'd879,
      10'd891,
      10'd904,
      10'd916,
      10'd929,
      10'd941,
      10'd953,
      10'd965,
      10'd977,
      10'd989,
      10'd1001,
      10'd1012
  };

  logic [ EXP_W-1:0] exponent;
  logic [MANT_W-1:0] mantissa;

  // Find the leading one
  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (value[bit_index]) exponent = EXP_W'(bit_index);
    end
  end

  // Take the bits below it
  assign mantissa   = MANT_W'({value, {MANT_W{1'b0}}} >> exponent);

  assign log2_value = (value == '0) ? '0 : {EXP_W'(exponent), LOG2_TABLE[mantissa]};

endmodule
