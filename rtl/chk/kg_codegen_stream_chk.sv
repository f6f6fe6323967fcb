// Code fetch stream checker

module kg_codegen_stream_chk
  import kg_build_pkg::*;
#(
    parameter  int BUFFER_BITS = 96,
    localparam int NUM_SLOTS   = CHANNELS_PER_LANE,
    localparam int HELD_W      = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic signed [   HELD_W-1:0] held       [NUM_SLOTS],
    input logic        [NUM_SLOTS-1:0] shift_hot,
    input logic        [NUM_SLOTS-1:0] append_hot,
    input logic signed [   HELD_W-1:0] append_held
);

  localparam int DEFICIT_LIMIT = -64;

  // Step and landing each select at most one slot
  a_shift_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(shift_hot));

  a_append_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(append_hot));

  // A refill never overfills its buffer
  a_append_fits :
  assert property (@(posedge clk) disable iff (!rst_n) (|append_hot) |-> int'(append_held) <= BUFFER_BITS);

  // Held counts stay within the buffer and a bounded deficit
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    a_held_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(held[slot]) <= BUFFER_BITS && int'(held[slot]) >= DEFICIT_LIMIT);
  end

endmodule
