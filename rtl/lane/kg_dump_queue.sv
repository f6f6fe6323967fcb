// Ordered dump event queue

module kg_dump_queue
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int LANE_DEPTH  = 16,
    parameter int BATCH_DEPTH = 64
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [NUM_LANES-1:0] event_valid,
    input  dump_event_t [NUM_LANES-1:0] event_data,
    input  logic                        sample_done,
    output logic                        out_valid,
    input  logic                        out_ready,
    output dump_event_t                 out_data
);

  localparam int COUNT_W = $clog2(CHANNELS_PER_LANE + 1);
  localparam int TOTAL_W = $clog2(NUM_CHANNELS + 1);
  localparam int LANE_LEVEL_W = $clog2(LANE_DEPTH + 1);
  localparam int BATCH_LEVEL_W = $clog2(BATCH_DEPTH + 1);

  typedef logic [NUM_LANES-1:0][COUNT_W-1:0] batch_t;

  // Push readiness and levels are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    NUM_LANES-1:0] lane_push_ready;
  logic        [    NUM_LANES-1:0] lane_pop_valid;
  logic        [    NUM_LANES-1:0] lane_pop_ready;
  dump_event_t [    NUM_LANES-1:0] lane_pop_data;

  batch_t                          sample_count_q;
  batch_t                          sample_count;
  logic                            batch_push;
  logic                            batch_pop_valid;
  logic                            batch_pop_ready;
  batch_t                          batch_pop_data;
  logic        [BATCH_LEVEL_W-1:0] batch_level;
  logic        [ LANE_LEVEL_W-1:0] lane_level          [NUM_LANES];
  logic                            batch_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            draining_q;
  batch_t                          remaining_q;
  logic        [      TOTAL_W-1:0] total_q;
  logic        [    NUM_LANES-1:0] lane_pending;
  logic        [    NUM_LANES-1:0] select;
  logic                            advance;
  logic                            batch_total_nonzero;
  logic        [      TOTAL_W-1:0] batch_total;
  logic        [      TOTAL_W-1:0] batch_pop_total;

  // Queue each lane's events
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    kg_sync_fifo #(
        .WIDTH($bits(dump_event_t)),
        .DEPTH(LANE_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(event_valid[l]),
        .push_ready(lane_push_ready[l]),
        .push_data (event_data[l]),
        .pop_valid (lane_pop_valid[l]),
        .pop_ready (lane_pop_ready[l]),
        .pop_data  (lane_pop_data[l]),
        .level     (lane_level[l])
    );
  end

  // Count events per lane for the sample in progress
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      sample_count[l] = sample_count_q[l] + COUNT_W'(event_valid[l]);
    end
    batch_total = '0;
    for (int l = 0; l < NUM_LANES; l++) batch_total = batch_total + TOTAL_W'(sample_count[l]);
  end

  assign batch_total_nonzero = (batch_total != '0);
  assign batch_push = sample_done && batch_total_nonzero;

  always_ff @(posedge clk) begin
    if (!rst_n) sample_count_q <= '0;
    else if (sample_done) sample_count_q <= '0;
    else sample_count_q <= sample_count;
  end

  // Queue one batch per sample with dumps
  kg_sync_fifo #(
      .WIDTH($bits(batch_t)),
      .DEPTH(BATCH_DEPTH)
  ) u_batches (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(batch_push),
      .push_ready(batch_push_ready),
      .push_data (sample_count),
      .pop_valid (batch_pop_valid),
      .pop_ready (batch_pop_ready),
      .pop_data  (batch_pop_data),
      .level     (batch_level)
  );

  // Pick the lowest lane with events left in the batch
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) lane_pending[l] = (remaining_q[l] != '0);
    select = lane_pending & ~(lane_pending - 1'b1);
  end

  assign advance = draining_q && ((select & lane_pop_valid) != '0) && (!out_valid || out_ready);
  assign lane_pop_ready = advance ? select : '0;
  assign batch_pop_ready = !draining_q;

  always_comb begin
    batch_pop_total = '0;
    for (int l = 0; l < NUM_LANES; l++) batch_pop_total = batch_pop_total + TOTAL_W'(batch_pop_data[l]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining_q  <= 1'b0;
      remaining_q <= '0;
      total_q     <= '0;
    end else if (!draining_q) begin
      if (batch_pop_valid) begin
        draining_q  <= 1'b1;
        remaining_q <= batch_pop_data;
        total_q     <= batch_pop_total;
      end
    end else if (advance) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (select[l]) remaining_q[l] <= remaining_q[l] - 1'b1;
      end
      total_q <= total_q - 1'b1;
      if (total_q == TOTAL_W'(1)) draining_q <= 1'b0;
    end
  end

  // Hold the output until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (select[l]) out_data <= lane_pop_data[l];
      end
    end
  end

endmodule
