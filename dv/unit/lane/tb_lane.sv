// Correlator lane testbench

module tb_lane;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  `include "lane_tb_common.svh"

  `include "lane_taps.svh"
  `include "lane_nco_sum.svh"
  `include "lane_full_scale.svh"
  `include "lane_dump_order.svh"
  `include "lane_updates.svh"
  `include "lane_capture_epoch.svh"
  `include "lane_stop_move.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "lane_taps",
      "lane_nco_sum",
      "lane_full_scale",
      "lane_dump_order",
      "lane_updates",
      "lane_capture_epoch",
      "lane_stop_move":
      ;
      default:
      $fatal(1, "tb_lane: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
