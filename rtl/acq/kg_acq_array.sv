// Acquisition search array

module kg_acq_array
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int GROUP  = 16,
    parameter int FANOUT = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           kg_stream_if.sink                       passes,
           kg_code_rd_if.client                    code_rd,
           kg_acq_snap_if.array                    snap,
           kg_acq_psum_if.array                    psum,
    input  logic                [PSUM_BUFFERS-1:0] buf_free,
           kg_stream_if.source                     done,
    output logic                                   accumulating
);

  localparam int NUM_CELLS = NUM_HYPOTHESES;
  localparam int PREROLL_W = $clog2(NUM_CELLS);
  localparam int SAMPLE_IN_MS_W = $clog2(ACQ_SAMPLES_PER_MS);
  localparam logic [SAMPLE_IN_MS_W-1:0] LAST_SAMPLE_IN_MS = SAMPLE_IN_MS_W'(ACQ_SAMPLES_PER_MS - 1);
  localparam logic [ACQ_MS_W-1:0] LAST_MS = ACQ_MS_W'(ACQ_MS_PER_SNAPSHOT - 1);
  localparam int PASS_W = $bits(acq_pass_t);
  localparam int DONE_DEPTH = 2;
  localparam int DONE_LEVEL_W = $clog2(DONE_DEPTH + 1);

  typedef enum logic [2:0] {
    ARRAY_IDLE,
    ARRAY_LOAD,
    ARRAY_PREROLL,
    ARRAY_START,
    ARRAY_RUN
  } array_state_e;

  // Front sample stage, then one and two cycles later
  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic [ACQ_MS_W-1:0] ms;
    logic                buffer;
  } stage_t;

  array_state_e state;
  acq_pass_t offered;
  acq_pass_t pass_q;
  acq_pass_t drain_pass;
  logic [PSUM_BUFFERS-1:0] claimed;
  logic [PSUM_BUFFERS-1:0] usable;
  logic prefer;
  logic choice;
  logic accept;
  logic [PREROLL_W-1:0] preroll_left;
  logic [SAMPLE_IN_MS_W-1:0] sample_in_ms;
  logic [ACQ_MS_W-1:0] ms;
  logic final_sample;

  logic step0;
  logic step1;
  stage_t stage0;
  stage_t stage1;
  stage_t stage2;
  logic replica_restart;
  logic replica_filled;
  logic replica;
  logic signed [WIPED_W-1:0] wiped_i;
  logic signed [WIPED_W-1:0] wiped_q;
  logic root_drain;
  psum_t head;
  logic head_drain;
  logic pass_written;

  // The done queue status is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_push_ready;
  logic [DONE_LEVEL_W-1:0] done_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PASS_W-1:0] done_data;
  acq_pass_t done_pass;
  logic done_taken;

  // Take a pass when a buffer is free and not already ours
  assign usable = buf_free & ~claimed;
  assign choice = usable[prefer] ? prefer : !prefer;
  assign passes.ready = rst_n && (state == ARRAY_IDLE) && (|usable);
  assign accept = passes.valid && passes.ready;
  assign offered = passes.data;

  always_ff @(posedge clk) begin
    if (accept) begin
      pass_q             <= offered;
      pass_q.psum_buffer <= choice;
    end
  end

  // Claim a buffer until its pass is taken by the back end
  assign done_taken = done.valid && done.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed <= '0;
      prefer  <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin
        if (accept && choice == 1'(buffer)) claimed[buffer] <= 1'b1;
        else if (done_taken && done_pass.psum_buffer == 1'(buffer)) claimed[buffer] <= 1'b0;
      end
      if (accept) prefer <= !choice;
    end
  end

  // Sequence load, pre-roll, snapshot start and run
  assign final_sample = snap.valid && (ms == LAST_MS) && (sample_in_ms == LAST_SAMPLE_IN_MS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ARRAY_IDLE;
    end else begin
      unique case (state)
        ARRAY_IDLE:    if (accept) state <= ARRAY_LOAD;
        ARRAY_LOAD:    if (replica_filled) state <= ARRAY_PREROLL;
        ARRAY_PREROLL: if (preroll_left == PREROLL_W'(1)) state <= ARRAY_START;
        ARRAY_START:   state <= ARRAY_RUN;
        ARRAY_RUN:     if (final_sample) state <= ARRAY_IDLE;
        default:       state <= ARRAY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ARRAY_LOAD) preroll_left <= PREROLL_W'(NUM_CELLS - 1);
    else if (state == ARRAY_PREROLL) preroll_left <= preroll_left - 1'b1;
  end

  assign snap.start    = (state == ARRAY_START);
  assign snap.bank     = pass_q.bank;
  assign snap.snapshot = pass_q.snapshot;

  // Count samples within the millisecond
  always_ff @(posedge clk) begin
    if (state == ARRAY_START) begin
      sample_in_ms <= '0;
      ms           <= '0;
    end else if (snap.valid) begin
      if (sample_in_ms == LAST_SAMPLE_IN_MS) begin
        sample_in_ms <= '0;
        ms           <= ms + 1'b1;
      end else begin
        sample_in_ms <= sample_in_ms + 1'b1;
      end
    end
  end

  // Keep the pass for the done stream after its last sample
  always_ff @(posedge clk) begin
    if (final_sample) drain_pass <= pass_q;
  end

  // Step the replica in pre-roll and with every sample
  assign step0 = (state == ARRAY_PREROLL) || snap.valid;

  assign stage0 = '{
          valid: snap.valid,
          first: snap.valid && (sample_in_ms == '0),
          last: snap.valid && (sample_in_ms == LAST_SAMPLE_IN_MS),
          ms: ms,
          buffer: pass_q.psum_buffer
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step1  <= 1'b0;
      stage1 <= '0;
      stage2 <= '0;
    end else begin
      step1  <= step0;
      stage1 <= stage0;
      stage2 <= stage1;
    end
  end

  assign replica_restart = accept;

  kg_acq_replica u_replica (
      .clk          (clk),
      .rst_n        (rst_n),
      .code_rd      (code_rd),
      .restart      (replica_restart),
      .restart_phase(CODE_PHASE_W'(offered.block) << HYP_W),
      .restart_rate (offered.code_rate),
      .restart_code (offered.pilot_code),
      .filled       (replica_filled),
      .step         (step0),
      .replica      (replica)
  );

  kg_acq_wipe u_wipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (accept),
      .rate     (pass_q.carr_rate),
      .in_valid (snap.valid),
      .in_sample(snap.sample),
      .wiped_i  (wiped_i),
      .wiped_q  (wiped_q)
  );

  // The replica enters the tree one step ahead of its sample
  kg_acq_cells #(
      .NUM_CELLS(NUM_CELLS),
      .GROUP    (GROUP),
      .FANOUT   (FANOUT)
  ) u_cells (
      .clk         (clk),
      .rst_n       (rst_n),
      .root_shift  (step1),
      .root_replica(replica),
      .root_valid  (stage2.valid),
      .root_first  (stage2.first),
      .root_last   (stage2.last),
      .root_drain  (root_drain),
      .root_wiped_i(wiped_i),
      .root_wiped_q(wiped_q),
      .head        (head),
      .head_drain  (head_drain)
  );

  kg_acq_readout #(
      .NUM_CELLS(NUM_CELLS)
  ) u_readout (
      .clk         (clk),
      .rst_n       (rst_n),
      .close_valid (stage2.valid && stage2.last),
      .close_ms    (stage2.ms),
      .close_buffer(stage2.buffer),
      .root_drain  (root_drain),
      .head        (head),
      .head_drain  (head_drain),
      .psum        (psum),
      .pass_written(pass_written)
  );

  // Queue finished passes for the back end
  kg_sync_fifo #(
      .WIDTH(PASS_W),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pass_written),
      .push_ready(done_push_ready),
      .push_data (drain_pass),
      .pop_valid (done.valid),
      .pop_ready (done.ready),
      .pop_data  (done_data),
      .level     (done_level)
  );

  assign done_pass    = acq_pass_t'(done_data);
  assign done.data    = done_pass;
  assign accumulating = stage2.valid;

endmodule
