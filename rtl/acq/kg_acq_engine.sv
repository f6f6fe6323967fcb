// Acquisition engine

module kg_acq_engine
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_acq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           kg_decim_if.sink     decim,
           kg_code_rd_if.client code_rd,
           kg_stream_if.sink    jobs,
    input  acq_hint_t           hint,
           kg_stream_if.source  results,
    input  acq_cfg_t            cfg,
    output acq_status_t         status,
    output logic                done_event,
    output acq_banks_t          banks
);

  localparam int RING_W = $clog2(ACQ_SNAPSHOTS_PER_BANK * ACQ_SNAPSHOT_SAMPLES + 1);

  kg_stream_if #(.T(acq_pass_t)) issued ();
  kg_stream_if #(.T(acq_pass_t)) finished ();
  kg_stream_if #(.T(acq_peaks_t)) peaks ();
  kg_acq_snap_if snap ();
  kg_acq_psum_if psum ();

  logic                                     capture_enable;
  logic      [ANTENNA_W-1:0]                capture_antenna;
  logic                                     freeze;
  logic      [          1:0]                read_hold;
  logic                                     capture_bank;
  logic                                     frozen_valid;
  logic      [          1:0][ANTENNA_W-1:0] bank_antenna;
  logic      [          1:0][   RING_W-1:0] bank_count;
  sample_n_t [          1:0]                bank_last_n;
  logic      [          1:0]                buf_free;
  logic                                     accumulating;
  logic                                     pass_done;

  assign pass_done = finished.valid && finished.ready;

  // Snapshot banks
  kg_acq_snapshot u_snapshot (
      .clk         (clk),
      .rst_n       (rst_n),
      .decim       (decim),
      .snap        (snap.store),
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

  // Job and pass control
  kg_acq_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .jobs           (jobs),
      .hint           (hint),
      .results        (results),
      .cfg            (cfg),
      .status         (status),
      .done_event     (done_event),
      .passes         (issued.source),
      .pass_done      (pass_done),
      .pass_done_bank (finished.data.bank),
      .accumulating   (accumulating),
      .peaks          (peaks.sink),
      .capture_enable (capture_enable),
      .capture_antenna(capture_antenna),
      .freeze         (freeze),
      .read_hold      (read_hold),
      .capture_bank   (capture_bank),
      .frozen_valid   (frozen_valid),
      .bank_antenna   (bank_antenna),
      .bank_count     (bank_count),
      .bank_last_n    (bank_last_n),
      .banks          (banks)
  );

  // Search array
  kg_acq_array u_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .passes      (issued.sink),
      .code_rd     (code_rd),
      .snap        (snap.array),
      .psum        (psum.array),
      .buf_free    (buf_free),
      .done        (finished.source),
      .accumulating(accumulating)
  );

  // FFT back end and tracker
  kg_acq_backend u_backend (
      .clk     (clk),
      .rst_n   (rst_n),
      .psum    (psum.backend),
      .buf_free(buf_free),
      .passes  (finished.sink),
      .peaks   (peaks.source)
  );

endmodule
