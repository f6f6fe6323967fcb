// Acquisition FFT back end

module kg_acq_backend
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           kg_acq_psum_if.backend                    psum,
    output logic                  [PSUM_BUFFERS-1:0] buf_free,
           kg_stream_if.sink                         passes,
           kg_stream_if.source                       peaks
);

  localparam int ROW_HYPS = 8;
  localparam int ROW_SLOT_W = $clog2(ROW_HYPS);
  localparam int DATA_W = PSUM_W + 4;
  localparam int TAG_W = HYP_W + 1;
  localparam int POS_W = 4;
  localparam int SETTLE_CYCLES = 3;
  localparam int HALF_MS = ACQ_SAMPLES_PER_MS / 2;
  localparam logic [HYP_W-1:0] LAST_HYP = HYP_W'(NUM_HYPOTHESES - 1);

  typedef enum logic [2:0] {
    BE_IDLE,
    BE_FEED,
    BE_DRAIN,
    BE_SETTLE,
    BE_WRAP,
    BE_RESULT
  } backend_state_e;

  backend_state_e state;

  // Rates and codes of a pass serve the array only
  /* verilator lint_off UNUSEDSIGNAL */
  acq_pass_t pass_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lower_valid;
  logic edge_valid;
  logic [ACQ_BLOCK_W-1:0] edge_block;
  logic signed [COARSE_W-1:0] edge_coarse;
  logic [1:0] settle_count;
  logic tracker_clear;
  logic tracker_finish;
  logic tracker_busy;
  logic release_en;

  // Feed counters
  logic feed_active;
  logic [HYP_W-1:0] feed_hyp;
  logic feed_flip;
  logic [POS_W-1:0] feed_pos;
  logic feed_last;

  // Pipeline wires
  psum_t [ROW_HYPS-1:0] read_row;
  logic signed [DATA_W-1:0] fft_in_re;
  logic signed [DATA_W-1:0] fft_in_im;
  logic [POS_W-1:0] fft_in_pos;
  logic fft_in_valid;
  logic [TAG_W-1:0] fft_in_tag;
  logic signed [DATA_W-1:0] fft_out_re;
  logic signed [DATA_W-1:0] fft_out_im;
  logic [3:0] fft_out_bin;
  logic fft_out_valid;
  logic [TAG_W-1:0] fft_out_tag;
  logic power_valid;
  logic power_flip;
  logic [3:0] power_bin;
  logic [HYP_W-1:0] power_hyp;
  logic [ACQ_POWER_W-1:0] power_value;
  logic cand_valid;
  logic [HYP_W-1:0] cand_hyp;
  logic [3:0] cand_bin;
  logic [ACQ_POWER_W-1:0] cand_sum;
  logic [ACQ_POWER_W-1:0] cand_lower;
  logic row_done;
  logic [HYP_W-1:0] row_done_hyp;

  assign feed_last = feed_hyp == LAST_HYP && feed_flip && feed_pos == '1;

  // Sequence passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= BE_IDLE;
      feed_active <= 1'b0;
      settle_count <= '0;
      edge_valid <= 1'b0;
    end else begin
      case (state)
        BE_IDLE: begin
          if (passes.valid && passes.ready) begin
            state <= BE_FEED;
            feed_active <= 1'b1;
            if (passes.data.first_tile && passes.data.first_snapshot) edge_valid <= 1'b0;
          end
        end
        BE_FEED: begin
          if (feed_last) begin
            state <= BE_DRAIN;
            feed_active <= 1'b0;
          end
        end
        BE_DRAIN: begin
          if (row_done && row_done_hyp == LAST_HYP) begin
            state <= BE_SETTLE;
            settle_count <= 2'(SETTLE_CYCLES - 1);
          end
        end
        BE_SETTLE: begin
          settle_count <= settle_count - 1'b1;
          if (settle_count == '0) state <= BE_WRAP;
        end
        BE_WRAP: begin
          if (pass_q.last_snapshot) begin
            edge_valid <= 1'b1;
          end
          state <= (pass_q.last_snapshot && pass_q.last_tile) ? BE_RESULT : BE_IDLE;
        end
        BE_RESULT: begin
          if (peaks.valid && peaks.ready) state <= BE_IDLE;
        end
        default: state <= BE_IDLE;
      endcase
    end
  end

  assign passes.ready = rst_n && state == BE_IDLE && !tracker_busy;
  assign tracker_clear = passes.valid && passes.ready && passes.data.first_tile &&
      passes.data.first_snapshot;
  assign tracker_finish = state == BE_WRAP && pass_q.last_snapshot && pass_q.last_tile;
  assign release_en = state == BE_FEED && feed_last;

  // Hold the pass and its edge neighbour
  always_ff @(posedge clk) begin
    if (passes.valid && passes.ready) begin
      pass_q <= passes.data;
      lower_valid <= edge_valid && !(passes.data.first_tile && passes.data.first_snapshot) &&
          passes.data.block == edge_block && passes.data.coarse_bin == edge_coarse + 1'b1;
    end
    if (state == BE_WRAP && pass_q.last_snapshot) begin
      edge_block  <= pass_q.block;
      edge_coarse <= pass_q.coarse_bin;
    end
  end

  // Step hypothesis, run and point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_hyp  <= '0;
      feed_flip <= 1'b0;
      feed_pos  <= '0;
    end else if (feed_active) begin
      feed_pos <= feed_pos + 1'b1;
      if (feed_pos == '1) begin
        feed_flip <= !feed_flip;
        if (feed_flip) feed_hyp <= feed_hyp + 1'b1;
      end
    end else begin
      feed_hyp  <= '0;
      feed_flip <= 1'b0;
      feed_pos  <= '0;
    end
  end

  kg_acq_psum_mem u_psum_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .psum          (psum),
      .buf_free      (buf_free),
      .read_en       (feed_active && !feed_flip && int'(feed_pos) < ACQ_MS_PER_SNAPSHOT),
      .read_buffer   (pass_q.psum_buffer),
      .read_ms       (ACQ_MS_W'(feed_pos)),
      .read_group    (feed_hyp[HYP_W-1:ROW_SLOT_W]),
      .read_row      (read_row),
      .release_en    (release_en),
      .release_buffer(pass_q.psum_buffer)
  );

  // Find the last partial kept before the epoch
  // A partial is negated when most of it lies after the epoch. Splitting at the boundary below
  // the epoch instead leaves a whole partial of the wrong sign when the epoch falls early in it.
  logic [CODE_PHASE_W-1:0] epoch_phase;
  logic [CODE_PHASE_W-1:0] epoch_sample;
  logic [ACQ_MS_W-1:0] epoch_ms;
  logic epoch_inside;

  always_ff @(posedge clk) begin
    logic [ACQ_MS_W-1:0] count;
    if (feed_active && !feed_flip && feed_pos == '0) begin
      epoch_phase <= pass_q.base_phase + CODE_PHASE_W'(feed_hyp);
    end
    epoch_inside <= epoch_phase != '0 && int'(epoch_phase) <= CODE_PHASES - HALF_MS;
    epoch_sample <= CODE_PHASE_W'(CODE_PHASES) - epoch_phase;
    count = '0;
    for (int ms = 1; ms < ACQ_MS_PER_SNAPSHOT; ms++) begin
      if (int'(epoch_sample) >= ms * ACQ_SAMPLES_PER_MS + HALF_MS) count = count + 1'b1;
    end
    epoch_ms <= count;
  end

  // Select the partial, hold it, negate it after the epoch
  logic f0_valid;
  logic f0_flip;
  logic [POS_W-1:0] f0_pos;
  logic [HYP_W-1:0] f0_hyp;
  logic f1_valid;
  logic f1_flip;
  logic [POS_W-1:0] f1_pos;
  logic [HYP_W-1:0] f1_hyp;
  psum_t held[ACQ_MS_PER_SNAPSHOT];
  psum_t chosen;
  logic in_snapshot;
  logic negate;

  // Wait two cycles for the row, as the buffers register their pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f0_valid <= 1'b0;
      f1_valid <= 1'b0;
    end else begin
      f0_valid <= feed_active;
      f1_valid <= f0_valid;
    end
  end

  always_ff @(posedge clk) begin
    f0_flip <= feed_flip;
    f0_pos  <= feed_active ? feed_pos : '0;
    f0_hyp  <= feed_hyp;
    f1_flip <= f0_flip;
    f1_pos  <= f0_pos;
    f1_hyp  <= f0_hyp;
  end

  assign in_snapshot = int'(f1_pos) < ACQ_MS_PER_SNAPSHOT;
  assign negate = f1_flip && epoch_inside && ACQ_MS_W'(f1_pos) > epoch_ms;
  assign chosen = f1_flip ? held[ACQ_MS_PER_SNAPSHOT-1] : read_row[f1_hyp[ROW_SLOT_W-1:0]];

  // Shift partials in on the first run and rotate them out on the second
  always_ff @(posedge clk) begin
    if (f1_valid && in_snapshot) begin
      held[0] <= chosen;
      for (int ms = 1; ms < ACQ_MS_PER_SNAPSHOT; ms++) held[ms] <= held[ms-1];
    end
  end

  always_ff @(posedge clk) begin
    if (f1_valid && in_snapshot) begin
      fft_in_re <= negate ? -DATA_W'(chosen.i) : DATA_W'(chosen.i);
      fft_in_im <= negate ? -DATA_W'(chosen.q) : DATA_W'(chosen.q);
    end else begin
      fft_in_re <= '0;
      fft_in_im <= '0;
    end
    fft_in_pos <= f1_pos;
    fft_in_tag <= {f1_flip, f1_hyp};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_in_valid <= 1'b0;
    end else begin
      fft_in_valid <= f1_valid;
    end
  end

  kg_acq_fft #(
      .DATA_W(DATA_W),
      .TAG_W (TAG_W)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_re    (fft_in_re),
      .in_im    (fft_in_im),
      .in_pos   (fft_in_pos),
      .in_valid (fft_in_valid),
      .in_tag   (fft_in_tag),
      .out_re   (fft_out_re),
      .out_im   (fft_out_im),
      .out_bin  (fft_out_bin),
      .out_valid(fft_out_valid),
      .out_tag  (fft_out_tag)
  );

  kg_acq_power #(
      .DATA_W(DATA_W)
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .shift    (pass_q.power_shift),
      .in_re    (fft_out_re),
      .in_im    (fft_out_im),
      .in_bin   (fft_out_bin),
      .in_valid (fft_out_valid),
      .in_flip  (fft_out_tag[HYP_W]),
      .in_hyp   (fft_out_tag[HYP_W-1:0]),
      .out_valid(power_valid),
      .out_flip (power_flip),
      .out_bin  (power_bin),
      .out_hyp  (power_hyp),
      .out_power(power_value)
  );

  kg_acq_noncoh u_noncoh (
      .clk           (clk),
      .rst_n         (rst_n),
      .first_snapshot(pass_q.first_snapshot),
      .last_snapshot (pass_q.last_snapshot),
      .lower_valid   (lower_valid),
      .in_valid      (power_valid),
      .in_flip       (power_flip),
      .in_bin        (power_bin),
      .in_hyp        (power_hyp),
      .in_power      (power_value),
      .cand_valid    (cand_valid),
      .cand_hyp      (cand_hyp),
      .cand_bin      (cand_bin),
      .cand_sum      (cand_sum),
      .cand_lower    (cand_lower),
      .row_done      (row_done),
      .row_done_hyp  (row_done_hyp)
  );

  kg_acq_tracker u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (tracker_clear),
      .finish    (tracker_finish),
      .base_phase(pass_q.base_phase),
      .coarse_bin(pass_q.coarse_bin),
      .t1        (pass_q.t1),
      .t2        (pass_q.t2),
      .cand_valid(cand_valid),
      .cand_hyp  (cand_hyp),
      .cand_bin  (cand_bin),
      .cand_sum  (cand_sum),
      .cand_lower(cand_lower),
      .busy      (tracker_busy),
      .peaks     (peaks)
  );

endmodule
