// Carrier wipe table

module kg_lane_carrier_lut (
    input  logic        [4:0] index,
    output logic signed [4:0] cos_value,
    output logic signed [4:0] sin_value
);

  logic signed [4:0] base_cos;
  logic signed [4:0] base_sin;

  // Look up the first quadrant, bin centres at (k + 0.5) / 32 cycle
  always_comb begin
    unique case (index[2:0])
      3'd0: begin
        base_cos = 5'sd13;
        base_sin = 5'sd1;
      end
      3'd1: begin
        base_cos = 5'sd12;
        base_sin = 5'sd4;
      end
      3'd2: begin
        base_cos = 5'sd11;
        base_sin = 5'sd6;
      end
      3'd3: begin
        base_cos = 5'sd10;
        base_sin = 5'sd8;
      end
      3'd4: begin
        base_cos = 5'sd8;
        base_sin = 5'sd10;
      end
      3'd5: begin
        base_cos = 5'sd6;
        base_sin = 5'sd11;
      end
      3'd6: begin
        base_cos = 5'sd4;
        base_sin = 5'sd12;
      end
      default: begin
        base_cos = 5'sd1;
        base_sin = 5'sd13;
      end
    endcase
  end

  // Rotate by the quadrant
  always_comb begin
    unique case (index[4:3])
      2'd0: begin
        cos_value = base_cos;
        sin_value = base_sin;
      end
      2'd1: begin
        cos_value = -base_sin;
        sin_value = base_cos;
      end
      2'd2: begin
        cos_value = -base_cos;
        sin_value = -base_sin;
      end
      default: begin
        cos_value = base_sin;
        sin_value = -base_cos;
      end
    endcase
  end

endmodule
