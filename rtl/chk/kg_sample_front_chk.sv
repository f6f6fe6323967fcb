// Sample front end reset and FIFO covers

module kg_sample_front_chk
  import kg_build_pkg::*;
#(
    parameter int LEVEL_W = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_ANTENNAS-1:0]              ant_clk,
    input logic [NUM_ANTENNAS-1:0]              ant_rst_n,
    input logic [NUM_ANTENNAS-1:0][LEVEL_W-1:0] fifo_level,
    input logic [NUM_ANTENNAS-1:0]              overflow_event
);

  // Reset the core alone while samples wait
  c_core_reset_alone :
  cover property (@(posedge clk) $fell(rst_n) && (&ant_rst_n) && fifo_level[0] != '0);

  // Hold the core in reset for one cycle only
  c_core_reset_one_cycle :
  cover property (@(posedge clk) $rose(rst_n) && $past(rst_n, 2));

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    logic others_running;

    assign others_running = rst_n && ((ant_rst_n | (NUM_ANTENNAS'(1) << antenna)) == '1) && fifo_level[antenna] != '0;

    // Reset one antenna while the core and the other antennas run
    c_antenna_reset_alone :
    cover property (@(posedge ant_clk[antenna]) $fell(ant_rst_n[antenna]) && others_running);

    c_overflow :
    cover property (@(posedge clk) disable iff (!rst_n) overflow_event[antenna]);
  end

endmodule
