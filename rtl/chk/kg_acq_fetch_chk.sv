// Replica chip fetch checker

module kg_acq_fetch_chk
  import kg_pkg::*;
#(
    parameter  int BUFFER_BITS = 64,
    localparam int HELD_W      = $clog2(BUFFER_BITS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   req,
    input logic                   gnt,
    input logic [CODE_ADDR_W-1:0] addr,
    input logic                   rvalid,
    input logic                   landing_valid,
    input logic                   consume,
    input logic [     HELD_W-1:0] held_a,
    input logic [     HELD_W-1:0] held_b
);

  // Hold a request until granted
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && req && !gnt |=> req && $stable(
      addr
  ));

  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> int'(addr) < PRIMARY_WORDS);

  // Every returned word was asked for
  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid == landing_valid);

  // Never run a buffer dry or past its size
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> held_a >= 2 && held_b >= 2);

  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(held_a) <= BUFFER_BITS && int'(held_b) <= BUFFER_BITS);

endmodule
