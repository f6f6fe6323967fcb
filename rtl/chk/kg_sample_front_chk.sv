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

  logic [NUM_ANTENNAS-1:0] others_running;

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    assign others_running[antenna] = rst_n && ((ant_rst_n | (NUM_ANTENNAS'(1) << antenna)) == '1);
  end

  // Reset the core alone while the antennas send samples
  c_core_reset_alone :
  cover property (@(posedge clk) $fell(rst_n) && (&ant_rst_n));

  // Hold the core in reset for one cycle only
  c_core_reset_one_cycle :
  cover property (@(posedge clk) $rose(rst_n) && $past(rst_n, 2));

  // Reset one antenna while the core and the other antenna run
  c_antenna_0_reset_alone :
  cover property (@(posedge ant_clk[0]) $fell(ant_rst_n[0]) && others_running[0]);

  c_antenna_0_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_event[0]);

  if (NUM_ANTENNAS > 1) begin : g_second
    c_antenna_1_reset_alone :
    cover property (@(posedge ant_clk[1]) $fell(ant_rst_n[1]) && others_running[1]);

    c_antenna_1_overflow :
    cover property (@(posedge clk) disable iff (!rst_n) overflow_event[1]);
  end

endmodule
