// Snapshot bank ownership proof harness

module kg_acq_snapshot_formal
  import kg_pkg::*;
  import kg_build_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = 9,
    localparam int RING_W           = $clog2(ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             decim_valid,
    input decim_sample_t [NUM_ANTENNAS-1:0] decim_sample,
    input sample_n_t                        decim_sample_n,
    input logic                             start,
    input logic                             start_bank,
    input logic          [  SNAP_IDX_W-1:0] start_snapshot,
    input logic                             enable,
    input logic          [   ANTENNA_W-1:0] antenna,
    input logic                             freeze,
    input logic          [             1:0] read_hold
);

  kg_decim_if decim ();
  kg_acq_snap_if snap ();

  logic                           capture_bank;
  logic                           frozen_valid;
  logic      [1:0][ANTENNA_W-1:0] bank_antenna;
  logic      [1:0][   RING_W-1:0] bank_count;
  sample_n_t [1:0]                bank_last_n;
  logic                           started = 1'b0;
  logic                           capture_last;
  logic                           reading;

  assign decim.valid    = decim_valid;
  assign decim.sample   = decim_sample;
  assign decim.sample_n = decim_sample_n;
  assign snap.start     = start;
  assign snap.bank      = start_bank;
  assign snap.snapshot  = start_snapshot;

  kg_acq_snapshot #(
      .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
  ) u_snapshot (
      .clk         (clk),
      .rst_n       (rst_n),
      .decim       (decim),
      .snap        (snap),
      .enable      (enable),
      .antenna     (antenna),
      .freeze      (freeze),
      .read_hold   (read_hold),
      .capture_bank(capture_bank),
      .frozen_valid(frozen_valid),
      .bank_antenna(bank_antenna),
      .bank_count  (bank_count),
      .bank_last_n (bank_last_n)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Drive the store as the control does
  // A sample comes at most every other cycle, a read starts only when the store is idle and
  // on a held bank, and the bank stays held while it is read.
  always_ff @(posedge clk) begin
    if (!rst_n) capture_last <= 1'b0;
    else capture_last <= decim_valid && enable;
  end

  assign reading = u_snapshot.read_active || u_snapshot.out_pending || snap.valid;

  always_comb begin
    if (rst_n) begin
      if (capture_last) assume (!(decim_valid && enable));
      if (start) assume (!reading && read_hold[start_bank]);
      if (u_snapshot.read_active) assume (read_hold[u_snapshot.read_bank]);
    end
  end

  // Never capture into the bank being read
  always_comb begin
    if (started && rst_n && u_snapshot.read_active) begin
      a_read_merge :
      assert (!(u_snapshot.sample_in && u_snapshot.target == u_snapshot.read_bank) &&
                             !(u_snapshot.merge_pending && u_snapshot.merge_bank == u_snapshot.read_bank));
    end
  end

endmodule
