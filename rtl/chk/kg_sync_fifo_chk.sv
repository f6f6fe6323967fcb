// Synchronous FIFO checker

module kg_sync_fifo_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [LEVEL_W-1:0] level,
    input logic [  PTR_W-1:0] write_ptr,
    input logic [  PTR_W-1:0] read_ptr
);

  // Bound level
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));

  // Keep the pointers inside the FIFO and apart by the level
  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(read_ptr) < DEPTH && int'(write_ptr) < DEPTH);

  a_pointer_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(read_ptr) + int'(level)) % DEPTH == int'(write_ptr));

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

  // Keep a copy of every entry, placed by the checker's own counts of pushes and pops
  logic [WIDTH-1:0] copy[DEPTH];
  int unsigned copy_write;
  int unsigned copy_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_write <= 0;
      copy_read  <= 0;
    end else begin
      if (push_valid && push_ready) begin
        copy[copy_write%DEPTH] <= push_data;
        copy_write <= copy_write + 1;
      end
      if (pop_valid && pop_ready) copy_read <= copy_read + 1;
    end
  end

  // Pop every entry once, in order and unchanged
  a_copy_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(copy_write - copy_read));

  a_copy_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == copy[copy_read%DEPTH]);

  // Pop on every open cycle while not empty, so an entry drains within the level ahead of it
  a_drain_step :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ready && level != '0 |-> pop_valid);

  // Refuse push when full
  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(DEPTH) |-> !push_ready);

endmodule
