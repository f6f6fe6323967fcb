// Two-flop synchronizer with late bits

module kg_sync_2ff #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // The script turns this undriven word into a free choice on every step
  logic [WIDTH-1:0] late;
  logic [WIDTH-1:0] d_before;
  logic [WIDTH-1:0] meta;

  // Take each late bit as it was at the previous edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_before <= RESET_VALUE;
      meta     <= RESET_VALUE;
      q        <= RESET_VALUE;
    end else begin
      d_before <= d;
      meta     <= (late & d_before) | (~late & d);
      q        <= meta;
    end
  end

endmodule
