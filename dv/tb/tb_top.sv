// Top-level testbench

module tb_top;
  timeunit 1ps; timeprecision 1ps;

  import kg_pkg::*;
  import kg_build_pkg::*;
  import kg_tb_pkg::*;

  // Records are unpacked whole and only some fields are checked
  /* verilator lint_off UNUSEDSIGNAL */
  // Sample numbers are 64-bit while register words are 32-bit
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  // Monitors update their bookkeeping in place on the clock edge
  /* verilator lint_off BLKSEQ */

  kg_tb_env env ();

  `include "top_smoke.svh"
  `include "top_track.svh"
  `include "top_raw.svh"
  `include "top_reset.svh"
  `include "top_random_init.svh"
  `include "top_lock.svh"
  `include "top_search_host.svh"
  `include "top_search.svh"
  `include "top_sustained.svh"
  `include "top_job_queue.svh"
  `include "top_timing.svh"
  `include "top_blanking.svh"
  `include "top_stream.svh"
  `include "top_move.svh"
  `include "top_sec_sync.svh"
  `include "top_coherent.svh"
  `include "top_reacq.svh"
  `include "top_reacq_stop.svh"
  `include "top_reacq_outage.svh"
  `include "top_reacq_retries.svh"
  `include "top_timing_modes.svh"
  `include "top_blank_boundary.svh"
  `include "top_stream_rates.svh"
  `include "top_sync_gen.svh"
  `include "top_side_peak.svh"
  `include "top_sync_retry.svh"
  `include "top_notch_common.svh"
  `include "top_notch_cw.svh"
  `include "top_notch_two.svh"
  `include "top_notch_pulses.svh"
  `include "top_notch_switch.svh"
  `include "top_notch_sweep.svh"
  `include "top_notch_noise.svh"
  `include "top_notch_antenna.svh"
  `include "top_meas_realign.svh"
  `include "top_raw_zero.svh"
  `include "top_event_empty.svh"
  `include "top_ant1_unused.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "top_smoke",
      "top_track",
      "top_raw",
      "top_reset",
      "top_random_init",
      "top_lock",
      "top_sustained",
      "top_search_lock",
      "top_search_absent",
      "top_job_queue",
      "top_pps",
      "top_time_mark",
      "top_blanking",
      "top_stream",
      "top_move",
      "top_sec_sync",
      "top_coherent",
      "top_reacq",
      "top_reacq_stop",
      "top_reacq_outage",
      "top_reacq_retries",
      "top_mark_stamp",
      "top_pps_modes",
      "top_blank_boundary",
      "top_stream_rates",
      "top_sync_gen",
      "top_side_peak",
      "top_sync_retry",
      "top_notch_cw",
      "top_notch_cw_20",
      "top_notch_cw_30",
      "top_notch_cw_long",
      "top_notch_cw_20_long",
      "top_notch_cw_30_long",
      "top_notch_cw_off",
      "top_notch_two",
      "top_notch_two_long",
      "top_notch_pulses",
      "top_notch_pulses_long",
      "top_notch_switch",
      "top_notch_sweep",
      "top_notch_sweep_long",
      "top_notch_noise",
      "top_notch_noise_long",
      "top_notch_antenna",
      "top_meas_realign",
      "top_raw_zero",
      "top_event_empty",
      "top_ant1_unused":
      ;
      default: $fatal(1, "tb_top: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
