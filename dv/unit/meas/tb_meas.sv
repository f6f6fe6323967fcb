// Measurement latch testbench

module tb_meas;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  // Testbench models keep state in blocking assignments, mix widths in checks and use part of wide records
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off MULTIDRIVENPROC */

  `include "meas_latch.svh"
  `include "meas_realign.svh"
  `include "meas_wrap.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "meas_latch": ;
      "meas_realign": ;
      "meas_wrap": ;
      default:
      $fatal(1, "tb_meas: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
