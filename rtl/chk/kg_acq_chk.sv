// Acquisition control checker

module kg_acq_chk
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = ACQ_SNAPSHOT_SAMPLES,
    localparam int RING_W           = $clog2(ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       jobs_ready,
    input logic                                       pass_valid,
    input logic                                       pass_ready,
    input acq_pass_t                                  pass_data,
    input logic                                       result_valid,
    input logic                                       result_ready,
    input acq_result_t                                result_data,
    input logic                                       peaks_valid,
    input logic                                       peaks_ready,
    input logic                                       done_event,
    input logic                                       freeze,
    input logic                                       capture_bank,
    input logic        [   RING_W-1:0]                capture_count,
    input logic        [   RING_W-1:0]                need,
    input logic        [          1:0]                in_flight,
    input logic        [          2:0]                outstanding_0,
    input logic        [          2:0]                outstanding_1,
    input logic        [          1:0]                read_hold,
    input logic                                       pass_done,
    input logic                                       pass_done_bank,
    input logic                                       frozen_valid,
    input logic        [          1:0][ANTENNA_W-1:0] bank_antenna,
    input logic        [          1:0][   RING_W-1:0] bank_count,
    input logic        [          2:0]                job_noncoh,
    input logic        [ANTENNA_W-1:0]                job_antenna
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

  // Count the passes of each bank that the array has taken and not finished
  logic [2:0] running[2];
  logic [RING_W-1:0] window;

  for (genvar bank = 0; bank < 2; bank++) begin : g_running
    logic add;
    logic remove;
    assign add    = pass_valid && pass_ready && pass_data.bank == 1'(bank);
    assign remove = pass_done && pass_done_bank == 1'(bank);

    always_ff @(posedge clk) begin
      if (!rst_n) running[bank] <= '0;
      else if (add && !remove) running[bank] <= running[bank] + 1'b1;
      else if (remove && !add) running[bank] <= running[bank] - 1'b1;
    end

    // Hold a bank from the offer of a pass on it until the pass is done
    a_hold_searched :
    assert property (@(posedge clk) disable iff (!rst_n)
        running[bank] != '0 || (pass_valid && pass_data.bank == 1'(bank)) |-> read_hold[bank]);
  end

  // Finish only passes taken, at most three a bank
  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> running[pass_done_bank] != '0);

  a_running_bound :
  assert property (@(posedge clk) disable iff (!rst_n) running[0] <= 3'd3 && running[1] <= 3'd3);

  // Work out the job's window from its own count
  always_comb begin
    if (job_noncoh == '0) window = RING_W'(SNAPSHOT_SAMPLES);
    else if (int'(job_noncoh) > ACQ_SNAPSHOTS_PER_BANK)
      window = RING_W'(ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES);
    else window = RING_W'(int'(job_noncoh) * SNAPSHOT_SAMPLES);
  end

  // Offer a pass only on the frozen bank, once it holds the job's window
  a_pass_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> frozen_valid && pass_data.bank != capture_bank);

  a_pass_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> bank_count[pass_data.bank] >= window && bank_antenna[pass_data.bank] == job_antenna);

endmodule
