// Dump queue checker

module kg_lane_queue_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LANES-1:0] event_valid,
    input logic [NUM_LANES-1:0] lane_push_ready,
    input logic                 batch_push,
    input logic                 batch_push_ready,
    input logic                 draining,
    input logic [NUM_LANES-1:0] select,
    input logic [NUM_LANES-1:0] lane_pop_valid
);

  // Lose no event and no batch
  a_lane_room :
  assert property (@(posedge clk) disable iff (!rst_n) (event_valid & ~lane_push_ready) == '0);

  a_batch_room :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch_push_ready);

  // Find the counted events in the lane queues
  a_counted_present :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> (select & lane_pop_valid) == select);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));

endmodule
