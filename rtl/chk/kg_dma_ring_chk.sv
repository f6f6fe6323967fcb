// DMA ring checker

module kg_dma_ring_chk #(
    parameter int DEPTH   = 8,
    parameter int LEVEL_W = 4,
    parameter int INDEX_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               running,
    input logic               push,
    input logic               pop,
    input logic               head_take,
    input logic               head_ready,
    input logic [LEVEL_W-1:0] level,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [INDEX_W-1:0] alloc_next,
    input logic [INDEX_W-1:0] size,
    input logic [       15:0] drop_count
);

  // Keep the FIFO in bounds
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(DEPTH) |-> !push);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) level == '0 |-> !pop);

  // Take only a ready head
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> head_ready);

  // Take at most every second cycle, as the head address is formed a cycle late
  a_take_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |=> !head_take);

  // Track the successor of the allocation index while running
  logic [INDEX_W-1:0] alloc_expected;
  assign alloc_expected = (alloc_index + 1'b1 == size) ? '0 : alloc_index + 1'b1;

  a_alloc_next :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> alloc_next == alloc_expected);

  // Count drops upward while running
  a_drops_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) running && $past(
      running
  ) |-> drop_count >= $past(
      drop_count
  ));

endmodule
