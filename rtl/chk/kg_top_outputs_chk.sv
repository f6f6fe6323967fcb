// Top-level control output checker

module kg_top_outputs_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] controls
);

  longint checked_cycles;

  // Count the cycles checked out of reset
  always_ff @(posedge clk) begin
    if (rst_n === 1'b1) checked_cycles <= checked_cycles + 1;
  end

  // Every valid, ready, last, interrupt and gain output is known once the reset is released
  a_controls_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(controls))
  else $error("control outputs %b after reset", controls);

  final $display("kg_top_outputs_chk: control outputs checked known on %0d cycles", checked_cycles);

endmodule
