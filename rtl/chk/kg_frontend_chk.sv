// Sample front end checker

module kg_frontend_chk
  import kg_build_pkg::*;
#(
    parameter int LEVEL_W = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 take,
    input logic [NUM_ANTENNAS-1:0]              take_present,
    input logic [NUM_ANTENNAS-1:0]              fifo_busy,
    input logic [NUM_ANTENNAS-1:0]              fifo_flush,
    input logic [NUM_ANTENNAS-1:0][LEVEL_W-1:0] fifo_level,
    input logic [NUM_ANTENNAS-1:0]              paired,
    input logic                                 underrun_event
);

  localparam int GAP_W = 8;

  logic [GAP_W-1:0] since_take;

  always_ff @(posedge clk) begin
    if (!rst_n) since_take <= GAP_W'(CYCLES_PER_SAMPLE);
    else if (take) since_take <= GAP_W'(1);
    else if (since_take != '1) since_take <= since_take + 1'b1;
  end

  // Space slots by a sample period
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> since_take >= GAP_W'(CYCLES_PER_SAMPLE));

  // Start a slot only on a held antenna 0 sample
  a_slot_needs_sample :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !fifo_busy[0] && fifo_level[0] != '0);

  // Antenna 0 is never flushed from the core side and never pairs
  a_antenna_0_master :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_flush[0] && !paired[0]);

  a_take_antenna_0 :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_present[0]);

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    a_pop_only_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) take_present[antenna] |-> take);

    a_pop_held_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_present[antenna] |-> !fifo_busy[antenna] && fifo_level[antenna] != '0);
  end

  if (NUM_ANTENNAS > 1) begin : g_pairing
    a_flush_unpairs :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_busy[1] |=> !paired[1]);

    a_follow_antenna_0 :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_busy[0] |-> fifo_flush[1]);

    a_pair_on_two :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && !paired[1] && take_present[1] |-> fifo_level[1] >= LEVEL_W'(2));

    a_underrun_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n) underrun_event |-> take && paired[1] && fifo_level[1] == '0);

    c_underrun :
    cover property (@(posedge clk) disable iff (!rst_n) underrun_event);
  end else begin : g_single
    a_no_underrun :
    assert property (@(posedge clk) disable iff (!rst_n) !underrun_event);
  end

endmodule
