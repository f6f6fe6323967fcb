// Acquisition control bank ownership proof harness

module kg_acq_ctrl_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = 9,
    localparam int RING_W           = $clog2(ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES + 1),
    localparam int RUNNING_W        = 3,
    localparam int MAX_RUNNING      = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             job_valid,
    input acq_job_t                         job_data,
    input acq_hint_t                        hint,
    input logic                             result_ready,
    input acq_cfg_t                         cfg,
    input logic                             pass_ready,
    input logic                             pass_done,
    input logic                             pass_done_bank,
    input logic                             accumulating,
    input logic                             peaks_valid,
    input acq_peaks_t                       peaks_data,
    input logic                             decim_valid,
    input decim_sample_t [NUM_ANTENNAS-1:0] decim_sample,
    input sample_n_t                        decim_sample_n
);

  kg_stream_if #(.T(acq_job_t)) jobs ();
  kg_stream_if #(.T(acq_result_t)) results ();
  kg_stream_if #(.T(acq_pass_t)) passes ();
  kg_stream_if #(.T(acq_peaks_t)) peaks ();
  kg_decim_if decim ();
  kg_acq_snap_if snap ();

  acq_status_t                                status;
  logic                                       done_event;
  logic                                       capture_enable;
  logic        [ANTENNA_W-1:0]                capture_antenna;
  logic                                       freeze;
  logic        [          1:0]                read_hold;
  logic                                       capture_bank;
  logic                                       frozen_valid;
  logic        [          1:0][ANTENNA_W-1:0] bank_antenna;
  logic        [          1:0][   RING_W-1:0] bank_count;
  sample_n_t   [          1:0]                bank_last_n;
  logic                                       started = 1'b0;
  logic                                       capture_last;
  logic                                       pass_take;
  logic        [RUNNING_W-1:0]                running         [2];
  logic        [          2:0]                job_noncoh;
  logic        [ANTENNA_W-1:0]                job_antenna;
  logic        [   RING_W-1:0]                job_need;

  assign jobs.valid     = job_valid;
  assign jobs.data      = job_data;
  assign results.ready  = result_ready;
  assign passes.ready   = pass_ready;
  assign peaks.valid    = peaks_valid;
  assign peaks.data     = peaks_data;
  assign decim.valid    = decim_valid;
  assign decim.sample   = decim_sample;
  assign decim.sample_n = decim_sample_n;
  assign snap.start     = 1'b0;
  assign snap.bank      = 1'b0;
  assign snap.snapshot  = '0;

  kg_acq_ctrl #(
      .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .jobs           (jobs),
      .hint           (hint),
      .results        (results),
      .cfg            (cfg),
      .status         (status),
      .done_event     (done_event),
      .passes         (passes),
      .pass_done      (pass_done),
      .pass_done_bank (pass_done_bank),
      .accumulating   (accumulating),
      .peaks          (peaks),
      .capture_enable (capture_enable),
      .capture_antenna(capture_antenna),
      .freeze         (freeze),
      .read_hold      (read_hold),
      .capture_bank   (capture_bank),
      .frozen_valid   (frozen_valid),
      .bank_antenna   (bank_antenna),
      .bank_count     (bank_count),
      .bank_last_n    (bank_last_n)
  );

  kg_acq_snapshot #(
      .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
  ) u_snapshot (
      .clk         (clk),
      .rst_n       (rst_n),
      .decim       (decim),
      .snap        (snap),
      .enable      (capture_enable),
      .antenna     (capture_antenna),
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

  // Drive samples and the array as the engine does
  // A sample comes at most every other cycle. The array holds at most three passes of a bank
  // and finishes only passes it has taken.
  always_ff @(posedge clk) begin
    if (!rst_n) capture_last <= 1'b0;
    else capture_last <= decim_valid && capture_enable;
  end

  assign pass_take = passes.valid && passes.ready;

  always_comb begin
    if (rst_n) begin
      if (capture_last) assume (!(decim_valid && capture_enable));
      if (passes.valid && running[passes.data.bank] == RUNNING_W'(MAX_RUNNING))
        assume (!pass_ready);
      if (pass_done) assume (running[pass_done_bank] != '0);
    end
  end

  // Count the passes of each bank that the array has taken and not finished
  for (genvar bank = 0; bank < 2; bank++) begin : g_running
    logic add;
    logic remove;
    assign add    = pass_take && passes.data.bank == 1'(bank);
    assign remove = pass_done && pass_done_bank == 1'(bank);

    always_ff @(posedge clk) begin
      if (!rst_n) running[bank] <= '0;
      else if (add && !remove) running[bank] <= running[bank] + 1'b1;
      else if (remove && !add) running[bank] <= running[bank] - 1'b1;
    end
  end

  // Work out the window each job needs from the job as taken
  always_ff @(posedge clk) begin
    if (jobs.valid && jobs.ready) begin
      job_noncoh  <= job_data.noncoh_count;
      job_antenna <= job_data.antenna;
    end
  end

  always_comb begin
    if (job_noncoh == '0) job_need = RING_W'(SNAPSHOT_SAMPLES);
    else if (int'(job_noncoh) > ACQ_SNAPSHOTS_PER_BANK)
      job_need = RING_W'(ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES);
    else job_need = RING_W'(int'(job_noncoh) * SNAPSHOT_SAMPLES);
  end

  // Check that a pass is offered only on a frozen bank that holds the job's window, and that
  // no sample is written to a bank while a pass on it is offered or running
  always_comb begin
    if (started && rst_n) begin
      if (passes.valid) begin
        a_pass_frozen : assert (frozen_valid && passes.data.bank != capture_bank);
        a_pass_complete :
        assert (bank_count[passes.data.bank] >= job_need && bank_antenna[passes.data.bank] == job_antenna);
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_check
    always_comb begin
      if (started && rst_n && (running[bank] != '0 || (passes.valid && passes.data.bank == 1'(bank)))) begin
        a_hold_searched : assert (read_hold[bank]);
        a_no_write_searched :
        assert (!(u_snapshot.sample_in && u_snapshot.target == 1'(bank)) &&
                !(u_snapshot.merge_pending && u_snapshot.merge_bank == 1'(bank)));
      end
    end
  end

endmodule
