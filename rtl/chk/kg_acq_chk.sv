// Acquisition control checker

module kg_acq_chk
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = ACQ_SNAPSHOT_SAMPLES,
    localparam int RING_W           = $clog2(ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     jobs_ready,
    input logic                     pass_valid,
    input logic                     pass_ready,
    input acq_pass_t                pass_data,
    input logic                     result_valid,
    input logic                     result_ready,
    input acq_result_t              result_data,
    input logic                     peaks_valid,
    input logic                     peaks_ready,
    input logic                     done_event,
    input logic                     freeze,
    input logic                     capture_bank,
    input logic        [RING_W-1:0] capture_count,
    input logic        [RING_W-1:0] need,
    input logic        [       1:0] in_flight,
    input logic        [       2:0] outstanding_0,
    input logic        [       2:0] outstanding_1,
    input logic        [       1:0] read_hold
);

  // Refuse jobs in reset
  a_jobs_reset :
  assert property (@(posedge clk) !rst_n |-> !jobs_ready);

  // Hold streams until taken
  a_pass_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_data
  ));

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid && !result_ready |=> result_valid && $stable(
      result_data
  ));

  // One result per job, each announced
  a_peaks_job :
  assert property (@(posedge clk) disable iff (!rst_n) peaks_valid && peaks_ready |-> in_flight != '0);

  a_done_result :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |-> result_valid);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'd2);

  // Freeze only a bank that holds the window
  a_freeze_count :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |-> capture_count >= need);

  // Capture never writes a bank that passes still read
  a_freeze_hold :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |-> !read_hold[capture_bank]);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_0 <= 3'd3 && outstanding_1 <= 3'd3);

endmodule
