// Search job queue proof harness

module kg_mgr_jobs_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 2) + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      host_valid,
    input acq_job_t                  host_data,
    input logic                      acq_ready,
    input logic                      reacq_valid,
    input acq_job_t                  reacq_job,
    input logic                      reacq_waiting,
    input logic      [ANTENNA_W-1:0] reacq_antenna,
    input sample_n_t                 sample_n,
    input logic      [          2:0] noncoh_count,
    input logic                      watch_host,
    input logic                      watch_reacq
);

  kg_stream_if #(.T(acq_job_t)) host_jobs ();
  kg_stream_if #(.T(acq_job_t)) acq_jobs ();

  logic                      reacq_ready;
  logic                      reacq_slot;
  logic                      capture_fresh;
  logic      [ANTENNA_W-1:0] capture_antenna;
  acq_hint_t                 hint;
  logic      [          3:0] level;
  logic      [  COUNT_W-1:0] refused_count;
  logic                      refused_event;
  logic                      started = 1'b0;
  logic                      host_push;
  logic                      reacq_take;
  logic                      take;
  logic                      host_take;
  logic                      reacq_out;
  logic                      host_pick;
  logic                      reacq_pick;
  logic      [  COUNT_W-1:0] pushed;
  logic      [  COUNT_W-1:0] taken;
  logic                      host_armed;
  logic      [  COUNT_W-1:0] host_index;
  logic                      host_done;
  logic                      reacq_armed;
  logic                      reacq_done;

  assign host_jobs.valid = host_valid;
  assign host_jobs.data  = host_data;
  assign acq_jobs.ready  = acq_ready;

  kg_mgr_jobs #(
      .DEPTH(DEPTH)
  ) u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_jobs          (host_jobs),
      .acq_jobs           (acq_jobs),
      .reacq_valid        (reacq_valid),
      .reacq_ready        (reacq_ready),
      .reacq_job          (reacq_job),
      .reacq_waiting      (reacq_waiting),
      .reacq_antenna      (reacq_antenna),
      .reacq_slot         (reacq_slot),
      .capture_fresh      (capture_fresh),
      .capture_antenna_out(capture_antenna),
      .sample_n           (sample_n),
      .noncoh_count       (noncoh_count),
      .hint               (hint),
      .level              (level),
      .refused_count      (refused_count),
      .refused_event      (refused_event)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Offer a reacquisition job as the channel manager does, held until taken and only while the
  // manager reports a reacquisition waiting
  logic reacq_held;

  always_ff @(posedge clk) begin
    if (!rst_n) reacq_held <= 1'b0;
    else reacq_held <= reacq_valid && !reacq_ready;
  end

  always_comb begin
    if (rst_n && reacq_valid) assume (reacq_waiting);
    if (rst_n && reacq_held) assume (reacq_valid);
  end

  // Tell host jobs from reacquisition jobs by their reacq bit, and mark each followed job by
  // the low bit of its generation
  // The queue never looks at either field, so the marks stand for any job.
  assign host_push  = host_jobs.valid && host_jobs.ready && u_jobs.queue_push_ready;
  assign reacq_take = reacq_valid && reacq_ready;
  assign take       = acq_jobs.valid && acq_jobs.ready;
  assign host_take  = take && !acq_jobs.data.reacq;
  assign reacq_out  = take && acq_jobs.data.reacq;
  assign host_pick  = host_push && watch_host && !host_armed;
  assign reacq_pick = reacq_take && watch_reacq && !reacq_armed;

  always_comb begin
    if (host_valid) assume (!host_data.reacq && host_data.gen[0] == host_pick);
    if (reacq_valid) assume (reacq_job.reacq && reacq_job.gen[0] == reacq_pick);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      taken  <= '0;
    end else begin
      if (host_push) pushed <= pushed + 1'b1;
      if (host_take) taken <= taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_armed  <= 1'b0;
      host_done   <= 1'b0;
      reacq_armed <= 1'b0;
      reacq_done  <= 1'b0;
    end else begin
      if (host_pick) begin
        host_armed <= 1'b1;
        host_index <= pushed;
      end
      if (host_take && acq_jobs.data.gen[0]) host_done <= 1'b1;
      if (reacq_pick) reacq_armed <= 1'b1;
      if (reacq_out && acq_jobs.data.gen[0]) reacq_done <= 1'b1;
    end
  end

  // Check that every job leaves once, host jobs in their order, a reacquisition job next, and
  // that no host job is loaded while a reacquisition waits
  always_comb begin
    if (started && rst_n) begin
      a_host_behind : assert (COUNT_W'(pushed - taken) <= COUNT_W'(DEPTH + 1));
      if (host_take && acq_jobs.data.gen[0]) begin
        a_host_place : assert (host_armed && !host_done && taken == host_index);
      end
      if (host_take && host_armed && !host_done && taken == host_index) begin
        a_host_present : assert (acq_jobs.data.gen[0]);
      end
      if (reacq_out && acq_jobs.data.gen[0]) begin
        a_reacq_once : assert (reacq_armed && !reacq_done);
      end
      if (reacq_armed && !reacq_done) begin
        a_reacq_next : assert (acq_jobs.valid && acq_jobs.data.reacq && acq_jobs.data.gen[0]);
      end
      if (u_jobs.queue_pop) begin
        a_host_after_reacq : assert (!reacq_valid && !reacq_waiting && acq_ready);
      end
      if (reacq_slot) begin
        a_reacq_slot : assert (acq_ready && !acq_jobs.valid && !reacq_valid);
      end
    end
  end

endmodule
