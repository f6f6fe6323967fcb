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
    input  logic                               reacq_waiting,
    input  logic               [ANTENNA_W-1:0] reacq_antenna,
    output logic                               reacq_slot,
    output logic                               capture_fresh,
    output logic               [ANTENNA_W-1:0] capture_antenna_out,
    input  sample_n_t                          sample_n,
    input  logic               [          2:0] noncoh_count,
    output acq_hint_t                          hint,
    output logic               [          3:0] level,
    output logic               [  COUNT_W-1:0] refused_count,
    output logic                               refused_event
);

  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int SNAPSHOT_SPAN = ACQ_SNAPSHOT_SAMPLES * DECIMATION;
  localparam int CAPTURE_MARGIN = 4096;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic                   port_enable;
  logic                   queue_push_ready;
  logic                   queue_valid;
  acq_job_t               queue_head;
  logic                   queue_pop;
  logic     [LEVEL_W-1:0] queue_level;
  logic                   refuse;
  logic                   out_valid;
  acq_job_t               out_job;
  logic                   out_free;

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
  assign out_free = !out_valid || acq_jobs.ready;
  assign reacq_ready = out_free;
  assign queue_pop = out_free && !reacq_valid && !reacq_waiting && queue_valid && acq_jobs.ready;

  // A reacquisition predicts its code phase for the moment the engine is free, so it is started
  // only while the engine is ready and nothing else is offered
  assign reacq_slot = port_enable && acq_jobs.ready && !out_valid && !reacq_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= reacq_valid || queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      if (reacq_valid) out_job <= reacq_job;
      else out_job <= queue_head;
    end
  end

  assign acq_jobs.valid = out_valid;
  assign acq_jobs.data  = out_job;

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

  // The engine freezes a window that ends when it takes a job, or when the capture of a new-snapshot
  // job completes if it is short, and the next capture starts there. The start kept here is never
  // earlier than the engine's, so a narrow search is asked for only on a window the prediction fits.
  sample_n_t capture_start;
  logic [ANTENNA_W-1:0] capture_antenna;
  sample_n_t capture_need;
  sample_n_t capture_full;
  logic [1:0] capture_settle;
  logic take;
  logic [1:0] take_stage;
  sample_n_t take_base;
  sample_n_t take_span;
  sample_n_t take_end;

  assign take = acq_jobs.valid && acq_jobs.ready;

  // Span of a job's snapshots, one to four
  function automatic sample_n_t snapshots_span(input logic [2:0] count);
    case (count)
      3'd0, 3'd1: return SAMPLE_N_W'(SNAPSHOT_SPAN);
      3'd2: return SAMPLE_N_W'(2 * SNAPSHOT_SPAN);
      3'd3: return SAMPLE_N_W'(3 * SNAPSHOT_SPAN);
      default: return SAMPLE_N_W'(4 * SNAPSHOT_SPAN);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    capture_need <= snapshots_span(noncoh_count) + SAMPLE_N_W'(CAPTURE_MARGIN);
  end

  // Find the latest freeze of a taken job
  always_ff @(posedge clk) begin
    if (take) begin
      take_base <= (out_job.antenna == capture_antenna) ? capture_start : sample_n;
      take_span <= snapshots_span(out_job.noncoh_count);
    end
    take_end <= take_base + take_span;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_start   <= '0;
      capture_antenna <= '0;
      capture_settle  <= 2'd3;
      capture_fresh   <= 1'b0;
      take_stage      <= '0;
    end else begin
      take_stage <= {take_stage[0], take};
      if (take) begin
        capture_start  <= sample_n;
        capture_settle <= 2'd3;
        capture_fresh  <= 1'b0;
      end else if (take_stage[1]) begin
        if (take_end > capture_start) capture_start <= take_end;
        capture_settle <= 2'd3;
        capture_fresh  <= 1'b0;
      end else if (hint.valid && hint.antenna != capture_antenna) begin
        // Keep a freeze that is still to come, because the new antenna is captured only after it
        if (sample_n > capture_start) capture_start <= sample_n;
        capture_antenna <= hint.antenna;
        capture_settle  <= 2'd3;
        capture_fresh   <= 1'b0;
      end else begin
        if (capture_settle != '0) capture_settle <= capture_settle - 1'b1;
        capture_fresh <= (capture_settle == '0) && (sample_n >= capture_full);
      end
      capture_full <= capture_start + capture_need;
    end
  end

  assign capture_antenna_out = capture_antenna;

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
