// Lowest set bit

module kg_mgr_first_set
  import kg_pkg::*;
#(
    parameter int WIDTH = 48
) (
    input  logic     [WIDTH-1:0] bits,
    output logic                 found,
    output channel_t             index
);

  always_comb begin
    found = 1'b0;
    index = '0;
    for (int k = WIDTH - 1; k >= 0; k--) begin
      if (bits[k]) begin
        found = 1'b1;
        index = channel_t'(k);
      end
    end
  end

endmodule
