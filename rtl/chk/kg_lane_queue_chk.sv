// Dump queue checker

module kg_lane_queue_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    localparam int COUNT_W = $clog2(CHANNELS_PER_LANE + 1),
    localparam int TOTAL_W = $clog2(NUM_CHANNELS + 1)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [NUM_LANES-1:0]              event_valid,
    input logic        [NUM_LANES-1:0]              lane_push_ready,
    input logic                                     batch_push,
    input logic                                     batch_push_ready,
    input logic                                     draining,
    input logic        [NUM_LANES-1:0]              select,
    input logic        [NUM_LANES-1:0]              lane_pop_valid,
    input dump_event_t [NUM_LANES-1:0]              event_data,
    input logic                                     sample_done,
    input logic                                     advance,
    input dump_event_t [NUM_LANES-1:0]              lane_pop_data,
    input logic        [NUM_LANES-1:0][COUNT_W-1:0] open_count,
    input logic        [NUM_LANES-1:0][COUNT_W-1:0] batch_count,
    input logic        [NUM_LANES-1:0][COUNT_W-1:0] remaining,
    input logic        [  TOTAL_W-1:0]              total
);

  localparam int LANE_IDX_W = $clog2(NUM_LANES);
  localparam int PENDING_W = 16;

  logic [NUM_LANES-1:0][COUNT_W-1:0] sample_count;
  logic [PENDING_W-1:0] closed_pending;
  logic [PENDING_W-1:0] sample_total;
  logic [PENDING_W-1:0] lanes_below;
  logic watch_armed;
  logic watch_closed;
  logic [LANE_IDX_W-1:0] watch_lane;
  logic [COUNT_W-1:0] watch_rank;
  dump_event_t watch_data;
  logic [PENDING_W-1:0] watch_ahead;
  logic event_found;
  logic [LANE_IDX_W-1:0] event_lane;
  logic [LANE_IDX_W-1:0] focus_lane;

  // Count events of the open sample, and those of closed samples still queued
  always_ff @(posedge clk) begin
    if (!rst_n || sample_done) sample_count <= '0;
    else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        sample_count[l] <= sample_count[l] + COUNT_W'(event_valid[l]);
      end
    end
  end

  always_comb begin
    event_found = 1'b0;
    event_lane  = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (event_valid[l]) begin
        event_found = 1'b1;
        event_lane  = LANE_IDX_W'(l);
      end
    end
    focus_lane   = watch_armed ? watch_lane : event_lane;
    sample_total = '0;
    lanes_below  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      sample_total = sample_total + PENDING_W'(sample_count[l]) + PENDING_W'(event_valid[l]);
      if (LANE_IDX_W'(l) < focus_lane) begin
        lanes_below = lanes_below + PENDING_W'(sample_count[l]) + PENDING_W'(event_valid[l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) closed_pending <= '0;
    else closed_pending <= closed_pending + (sample_done ? sample_total : '0) - PENDING_W'(advance);
  end

  // Follow one event at a time
  // Its place is known when its sample closes: every event of earlier samples, those of lower
  // lanes in its sample, and those before it in its own lane go out ahead of it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed  <= 1'b0;
      watch_closed <= 1'b0;
    end else if (!watch_armed && event_found) begin
      watch_armed <= 1'b1;
      watch_closed <= sample_done;
      watch_lane <= event_lane;
      watch_rank <= sample_count[event_lane];
      watch_data <= event_data[event_lane];
      watch_ahead  <= closed_pending - PENDING_W'(advance) + lanes_below + PENDING_W'(sample_count[event_lane]);
    end else if (watch_armed && !watch_closed) begin
      if (sample_done) begin
        watch_closed <= 1'b1;
        watch_ahead  <= closed_pending - PENDING_W'(advance) + lanes_below + PENDING_W'(watch_rank);
      end
    end else if (watch_armed && advance) begin
      if (watch_ahead == '0) watch_armed <= 1'b0;
      else watch_ahead <= watch_ahead - 1'b1;
    end
  end

  // Send the followed event in its place
  a_dump_order :
  assert property (@(posedge clk) disable iff (!rst_n) watch_armed && watch_closed && watch_ahead == '0 && advance |->
      select[watch_lane] && lane_pop_data[watch_lane] == watch_data);

  // Lose no event and no batch
  a_lane_room :
  assert property (@(posedge clk) disable iff (!rst_n) (event_valid & ~lane_push_ready) == '0);

  a_batch_room :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch_push_ready);

  // Find the counted events in the lane queues
  a_counted_present :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> (select & lane_pop_valid) == select);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));

  // Keep every count within a lane's channels, and the drain total equal to its lane counts
  logic [PENDING_W-1:0] remaining_total;
  logic [PENDING_W-1:0] batch_total;

  always_comb begin
    remaining_total = '0;
    batch_total = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      remaining_total = remaining_total + PENDING_W'(remaining[l]);
      batch_total = batch_total + PENDING_W'(batch_count[l]);
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_count
    a_open_count :
    assert property (@(posedge clk) disable iff (!rst_n) open_count[l] <= COUNT_W'(CHANNELS_PER_LANE));

    a_batch_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        batch_push |-> batch_count[l] <= COUNT_W'(CHANNELS_PER_LANE));

    a_remaining_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        draining |-> remaining[l] <= COUNT_W'(CHANNELS_PER_LANE));
  end

  a_batch_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch_total != '0);

  a_draining_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining |-> PENDING_W'(total) == remaining_total && total != '0);

endmodule
