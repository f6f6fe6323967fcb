// Search job queue

module kg_mgr_jobs
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
           kg_stream_if.sink                   host_jobs,
           kg_stream_if.source                 acq_jobs,
    input  logic                               reacq_valid,
    output logic                               reacq_ready,
    input  acq_job_t                           reacq_job,
    input  logic                               reacq_reuse,
    input  sample_n_t                          reacq_window,
    // The frozen bank's snapshot count is checked when the window is chosen
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_banks_t                         banks,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               reacq_waiting,
    input  logic               [ANTENNA_W-1:0] reacq_antenna,
    output logic                               reacq_slot,
    output logic                               capture_fresh,
    output logic               [ANTENNA_W-1:0] capture_antenna_out,
    input  logic               [          2:0] noncoh_count,
    output acq_hint_t                          hint,
    output logic               [          3:0] level,
    output logic               [  COUNT_W-1:0] refused_count,
    output logic                               refused_event
);

  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic                    port_enable;
  logic                    queue_push_ready;
  logic                    queue_valid;
  acq_job_t                queue_head;
  logic                    queue_pop;
  logic      [LEVEL_W-1:0] queue_level;
  logic                    refuse;
  logic                    out_valid;
  acq_job_t                out_job;
  logic                    out_free;
  logic                    out_reuse;
  sample_n_t               out_window;
  logic                    window_kept;
  logic                    offered;
  logic                    rebuild;
  logic                    take;

  always_ff @(posedge clk) begin
    if (!rst_n) port_enable <= 1'b0;
    else port_enable <= 1'b1;
  end

  // Take every push and refuse one that finds the queue full
  assign host_jobs.ready = port_enable;
  assign refuse = host_jobs.valid && host_jobs.ready && !queue_push_ready;

  kg_sync_fifo #(
      .WIDTH($bits(acq_job_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(host_jobs.valid && host_jobs.ready),
      .push_ready(queue_push_ready),
      .push_data (host_jobs.data),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  // Load the output register, reacquisition first
  assign take = acq_jobs.valid && acq_jobs.ready;
  assign out_free = !out_valid || take;
  assign reacq_ready = out_free;
  assign queue_pop = out_free && !reacq_valid && !reacq_waiting && queue_valid && acq_jobs.ready;

  // A reacquisition predicts its code phase for the moment the engine is free, so it is started
  // only while the engine is ready and nothing else is offered
  assign reacq_slot = port_enable && acq_jobs.ready && !out_valid && !reacq_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_reuse <= 1'b0;
      offered   <= 1'b0;
    end else if (out_free) begin
      out_valid <= reacq_valid || queue_pop;
      out_reuse <= reacq_valid && reacq_reuse;
      offered   <= 1'b0;
    end else begin
      if (rebuild) out_reuse <= 1'b0;
      if (acq_jobs.valid) offered <= 1'b1;
    end
  end

  // Rebuild a reuse job whose window was replaced before it was offered as a full search of a new
  // capture. An offered job is held as it is, because the engine freezes only after a take.
  assign rebuild = out_valid && out_reuse && !window_kept && !offered;

  always_ff @(posedge clk) begin
    if (out_free) begin
      if (reacq_valid) out_job <= reacq_job;
      else out_job <= queue_head;
      out_window <= reacq_window;
    end else if (rebuild) begin
      out_job.new_snapshot <= 1'b1;
      out_job.first_block  <= '0;
      out_job.last_block   <= ACQ_BLOCK_W'(ACQ_BLOCKS - 1);
    end
  end

  assign window_kept = banks.frozen_valid && (banks.frozen_antenna == out_job.antenna) &&
      (banks.frozen_last_n0 == out_window);

  assign acq_jobs.valid = out_valid && (offered || !out_reuse || window_kept);
  assign acq_jobs.data = out_job;

  // Antenna of the next job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hint <= '0;
    end else if (out_valid) begin
      hint <= '{valid: 1'b1, antenna: out_job.antenna};
    end else if (reacq_valid) begin
      hint <= '{valid: 1'b1, antenna: reacq_job.antenna};
    end else if (reacq_waiting) begin
      hint <= '{valid: 1'b1, antenna: reacq_antenna};
    end else if (queue_valid) begin
      hint <= '{valid: 1'b1, antenna: queue_head.antenna};
    end else begin
      hint.valid <= 1'b0;
    end
  end

  // Capture state of the hinted antenna
  logic [2:0] capture_need;

  always_ff @(posedge clk) begin
    if (noncoh_count == '0) capture_need <= 3'd1;
    else if (noncoh_count > 3'(ACQ_SNAPSHOTS_PER_BANK)) capture_need <= 3'(ACQ_SNAPSHOTS_PER_BANK);
    else capture_need <= noncoh_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_fresh <= 1'b0;
    end else begin
      capture_fresh <= hint.valid && (banks.capture_antenna == hint.antenna) &&
          (banks.capture_snapshots >= capture_need);
    end
  end

  assign capture_antenna_out = hint.antenna;

  // Level and refusals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_count <= '0;
      refused_event <= 1'b0;
    end else begin
      refused_event <= refuse;
      if (refuse && refused_count != COUNT_W'(COUNT_MAX)) refused_count <= refused_count + 1'b1;
    end
  end

  assign level = 4'(queue_level);

endmodule
