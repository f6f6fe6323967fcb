// Sample front-end testbench

module tb_fe;
  // Test bookkeeping mixes int and longint counts, and monitors keep their order within an edge
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off BLKSEQ */
  // Antenna 1 checks sit behind antenna-count tests that the lite build never takes
  /* verilator lint_off SELRANGE */

  `include "tb_fe_env.svh"

  `include "fe_fifo_order.svh"
  `include "fe_reset_domains.svh"
  `include "fe_realign.svh"
  `include "fe_rate_offset.svh"
  `include "fe_dc_blank.svh"
  `include "fe_agc_settle.svh"
  `include "fe_agc_blanking.svh"
  `include "fe_decimator.svh"
  `include "fe_blank_runtime.svh"
  `include "fe_reset_tail.svh"
  `include "fe_notch_modes.svh"
  `include "fe_notch_engage.svh"
  `include "fe_notch_settings.svh"
  `include "fe_notch_blank.svh"
  `include "fe_notch_bound.svh"
  `include "fe_notch_clip.svh"
  `include "fe_notch_random.svh"
  `include "fe_notch_reset.svh"
  `include "fe_notch_bypass.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "fe_fifo_order",
      "fe_reset_domains",
      "fe_realign",
      "fe_rate_offset",
      "fe_dc_blank",
      "fe_agc_settle",
      "fe_agc_blanking",
      "fe_decimator",
      "fe_blank_runtime",
      "fe_reset_tail",
      "fe_notch_modes",
      "fe_notch_engage",
      "fe_notch_settings",
      "fe_notch_blank",
      "fe_notch_bound",
      "fe_notch_clip",
      "fe_notch_random",
      "fe_notch_reset",
      "fe_notch_bypass":
      ;
      default: $fatal(1, "tb_fe: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
