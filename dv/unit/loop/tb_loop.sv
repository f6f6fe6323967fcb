// Loop engine testbench

module tb_loop;
  import kg_pkg::*;
  import kg_build_pkg::*;
  import kg_loop_tb_pkg::*;

  // Channel numbers are int, and only their low bits index the channel arrays
  /* verilator lint_off UNUSEDSIGNAL */

  kg_loop_tb_env env ();

  `include "loop_pullin.svh"
  `include "loop_lock_time.svh"
  `include "loop_loss.svh"
  `include "loop_burst.svh"
  `include "loop_restart.svh"
  `include "loop_costas.svh"
  `include "loop_reset.svh"
  `include "loop_edges.svh"
  `include "loop_sidepeak.svh"
  `include "loop_jitter.svh"
  `include "loop_sync.svh"
  `include "loop_sync_gen.svh"
  `include "loop_coherent.svh"
  `include "loop_stream.svh"
  `include "loop_jitter_coherent.svh"
  `include "loop_pullin_bound.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "loop_pullin", "loop_lock_time", "loop_loss", "loop_burst", "loop_restart", "loop_costas", "loop_reset", "loop_edges",
          "loop_sidepeak", "loop_jitter", "loop_sync", "loop_sync_gen", "loop_coherent", "loop_stream",
          "loop_jitter_coherent", "loop_pullin_bound":
      ;
      default: $fatal(1, "tb_loop: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
