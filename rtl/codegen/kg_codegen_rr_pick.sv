// Round-robin pick

module kg_codegen_rr_pick #(
    parameter  int WIDTH   = 8,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] request,
    input  logic [INDEX_W-1:0] pointer,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  logic [  WIDTH-1:0] upper;
  logic               upper_found;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] lower_index;

  // Keep requests at or after the pointer
  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      upper[bit_index] = request[bit_index] && (bit_index >= int'(pointer));
    end
  end

  // Find lowest set bit of each half
  always_comb begin
    upper_found = 1'b0;
    upper_index = '0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (upper[bit_index]) begin
        upper_found = 1'b1;
        upper_index = INDEX_W'(bit_index);
      end
    end
  end

  always_comb begin
    lower_index = '0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (request[bit_index]) lower_index = INDEX_W'(bit_index);
    end
  end

  assign found = |request;
  assign index = upper_found ? upper_index : lower_index;

endmodule
