// Synchronous FIFO checker

module kg_sync_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [LEVEL_W-1:0] level
);

  // Bound level
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));

  // Track push and pop
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> level == $past(
      level
  ) + LEVEL_W'($past(
      push_valid && push_ready
  )) - LEVEL_W'($past(
      pop_valid && pop_ready
  )));

  // Hold head until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> !rst_n || (pop_valid && $stable(
      pop_data
  )));

  // Follow the next entry pushed while none is followed
  logic               watch_armed;
  logic [  WIDTH-1:0] watch_data;
  logic [LEVEL_W-1:0] watch_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
    end else if (!watch_armed && push_valid && push_ready) begin
      watch_armed <= 1'b1;
      watch_data  <= push_data;
      watch_ahead <= level - LEVEL_W'(pop_valid && pop_ready);
    end else if (watch_armed && pop_valid && pop_ready) begin
      if (watch_ahead == '0) watch_armed <= 1'b0;
      else watch_ahead <= watch_ahead - 1'b1;
    end
  end

  // Keep the followed entry until its turn, then pop it unchanged
  a_watch_held :
  assert property (@(posedge clk) disable iff (!rst_n) watch_armed |-> watch_ahead < level);

  a_watch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_armed && watch_ahead == '0 |-> pop_valid && pop_data == watch_data);

  // Refuse push when full
  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(DEPTH) |-> !push_ready);

endmodule
