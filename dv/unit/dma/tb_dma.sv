// DMA testbench

module tb_dma;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  // Testbench models keep state in blocking assignments, mix widths in checks and use part of wide records
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off MULTIDRIVENPROC */

  tb_dma_harness h ();

  `include "dma_rings.svh"
  `include "dma_raw.svh"
  `include "dma_reset.svh"
  `include "dma_ring_full.svh"
  `include "dma_burst.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "dma_rings", "dma_raw", "dma_raw_wrap", "dma_reset", "dma_ring_full", "dma_burst": ;
      default:
      $fatal(1, "tb_dma: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
