// Loop arithmetic testbench

module tb_loop_parts;
  `include "loop_cordic.svh"
  `include "loop_divider.svh"
  `include "loop_log2.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "loop_cordic", "loop_divider", "loop_log2": ;
      default:
      $fatal(1, "tb_loop_parts: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
