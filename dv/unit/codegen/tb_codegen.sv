// Code generator testbench

module tb_codegen;
  import kg_pkg::*;
  import tb_codegen_pkg::*;

  // Testbench processes update their own state in order, with blocking assignments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */
  // Random choices are drawn as integers and cut to the port width.
  /* verilator lint_off UNUSEDSIGNAL */

  `include "codegen_store.svh"
  `include "codegen_fetch_points.svh"
  `include "codegen_fetch_sweep_w.svh"
  `include "codegen_fetch_sweep_p.svh"
  `include "codegen_fetch_stress.svh"
  `include "codegen_fetch_jump.svh"
  `include "codegen_fetch_period.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "codegen_store",
      "codegen_fetch_points",
      "codegen_fetch_sweep_w",
      "codegen_fetch_sweep_p",
      "codegen_fetch_stress",
      "codegen_fetch_jump",
      "codegen_fetch_period":
      ;
      default:
      $fatal(1, "tb_codegen: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
