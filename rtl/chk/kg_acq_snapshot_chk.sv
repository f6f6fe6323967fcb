// Snapshot store checker

module kg_acq_snapshot_chk
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = ACQ_SNAPSHOT_SAMPLES,
    localparam int RING_SAMPLES     = ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES,
    localparam int RING_W           = $clog2(RING_SAMPLES + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   decim_valid,
    input logic                   start,
    input logic                   start_bank,
    input logic [1:0]             read_hold,
    input logic                   snap_valid,
    input logic                   reading,
    input logic                   read_active,
    input logic                   read_bank,
    input logic                   sample_in,
    input logic                   target,
    input logic                   merge_pending,
    input logic                   merge_bank,
    input logic [1:0][RING_W-1:0] bank_count
);

  int stream_count;

  // Count the samples of each read
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stream_count <= 0;
    end else if (snap_valid) begin
      stream_count <= stream_count + 1;
    end
  end

  // Capture needs two cycles per sample
  a_decim_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) decim_valid |=> !decim_valid);

  // One read at a time, never of the bank being written
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !reading);

  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> read_hold[start_bank]);

  a_read_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_active && ((sample_in && target == read_bank) || (merge_pending && merge_bank == read_bank))));

  // Keep a bank held while it is read, as the capture relies on
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_active |-> read_hold[read_bank]);

  // Each read gives exactly one snapshot
  a_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> stream_count < SNAPSHOT_SAMPLES);

  a_stream_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid && stream_count < SNAPSHOT_SAMPLES - 1 |=> snap_valid);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_count[0] <= RING_W'(RING_SAMPLES) && bank_count[1] <= RING_W'(RING_SAMPLES));

endmodule
