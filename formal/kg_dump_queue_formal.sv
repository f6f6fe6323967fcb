// Dump queue proof harness

module kg_dump_queue_formal
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int LANE_DEPTH  = 2,
    parameter  int BATCH_DEPTH = 2,
    parameter  bit CHECK_ORDER = 1'b1,
    parameter  bit CHECK_REACH = 1'b0,
    localparam int TAG_W       = 2,
    localparam int LANE_IDX_W  = $clog2(NUM_LANES),
    localparam int COUNT_W     = $clog2(CHANNELS_PER_LANE + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [NUM_LANES-1:0]            event_valid,
    input logic [NUM_LANES-1:0][TAG_W-1:0] event_tag,
    input logic                            sample_done,
    input logic                            out_ready
);

  // Tags of the two followed events
  localparam logic [TAG_W-1:0] TAG_FIRST = TAG_W'(1);
  localparam logic [TAG_W-1:0] TAG_SECOND = TAG_W'(2);

  dump_event_t [ NUM_LANES-1:0] event_data;
  logic                         out_valid;
  dump_event_t                  out_data;
  logic                         started = 1'b0;
  logic        [ NUM_LANES-1:0] first_now;
  logic        [ NUM_LANES-1:0] second_now;
  logic        [LANE_IDX_W-1:0] first_lane_now;
  logic        [LANE_IDX_W-1:0] second_lane_now;
  logic                         first_pushed;
  logic                         first_open;
  logic        [LANE_IDX_W-1:0] first_lane;
  logic                         second_pushed;
  logic                         first_out;
  logic                         second_out;
  logic                         out_take;
  logic        [     TAG_W-1:0] out_tag;

  // Carry only a tag, because the queue never looks at an event
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) event_data[l] = dump_event_t'(event_tag[l]);
  end

  kg_dump_queue #(
      .LANE_DEPTH (LANE_DEPTH),
      .BATCH_DEPTH(BATCH_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(event_valid),
      .event_data (event_data),
      .sample_done(sample_done),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep within the queue's room, as its users must
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (event_valid[l]) begin
        assume (u_queue.lane_push_ready[l]);
        assume (u_queue.sample_count_q[l] != COUNT_W'(CHANNELS_PER_LANE));
      end
    end
    if (u_queue.batch_push) assume (u_queue.batch_push_ready);
  end

  // Find the followed events as they are pushed
  always_comb begin
    first_lane_now  = '0;
    second_lane_now = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      first_now[l]  = event_valid[l] && event_tag[l] == TAG_FIRST;
      second_now[l] = event_valid[l] && event_tag[l] == TAG_SECOND;
      if (first_now[l]) first_lane_now = LANE_IDX_W'(l);
      if (second_now[l]) second_lane_now = LANE_IDX_W'(l);
    end
  end

  // Push each followed event once, the first one ahead in queue order
  // The first goes ahead when its sample closed earlier, or in the same sample from a lower lane
  // or earlier in the same lane.
  always_comb begin
    if (rst_n) begin
      assume ((first_now & (first_now - 1'b1)) == '0);
      assume ((second_now & (second_now - 1'b1)) == '0);
      if (first_now != '0) assume (!first_pushed);
      if (second_now != '0) begin
        assume (!second_pushed);
        assume ((first_pushed && (!first_open || first_lane <= second_lane_now)) ||
                (first_now != '0 && first_lane_now < second_lane_now));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pushed  <= 1'b0;
      first_open    <= 1'b0;
      second_pushed <= 1'b0;
    end else begin
      if (first_now != '0) begin
        first_pushed <= 1'b1;
        first_open   <= !sample_done;
        first_lane   <= first_lane_now;
      end else if (sample_done) begin
        first_open <= 1'b0;
      end
      if (second_now != '0) second_pushed <= 1'b1;
    end
  end

  // Watch the output
  assign out_take = out_valid && out_ready;
  assign out_tag  = out_data[TAG_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_out  <= 1'b0;
      second_out <= 1'b0;
    end else if (out_take) begin
      if (out_tag == TAG_FIRST) first_out <= 1'b1;
      if (out_tag == TAG_SECOND) second_out <= 1'b1;
    end
  end

  // Sizes of the queue views
  localparam int LANE_PTR_W = (LANE_DEPTH > 1) ? $clog2(LANE_DEPTH) : 1;
  localparam int BATCH_PTR_W = (BATCH_DEPTH > 1) ? $clog2(BATCH_DEPTH) : 1;
  localparam int OWED_W = $clog2(CHANNELS_PER_LANE * (BATCH_DEPTH + 2) + LANE_DEPTH + 1);
  localparam int LANE_LEVEL_W = $clog2(LANE_DEPTH + 1);
  localparam int BATCH_LEVEL_W = $clog2(BATCH_DEPTH + 1);
  localparam int SEGMENT_W = $clog2(BATCH_DEPTH + 2);
  localparam int RANK_W = SEGMENT_W + LANE_IDX_W + LANE_PTR_W;
  localparam int COPIES_W = $clog2(NUM_LANES * LANE_DEPTH + 2);
  localparam int BATCH_TOTAL_W = $clog2(NUM_CHANNELS + 1);
  localparam logic [SEGMENT_W-1:0] OPEN_SEGMENT = SEGMENT_W'(BATCH_DEPTH + 1);

  logic [NUM_LANES-1:0][LANE_DEPTH-1:0][TAG_W-1:0] slot_tag;
  logic [NUM_LANES-1:0][LANE_DEPTH-1:0] slot_held;
  logic [NUM_LANES-1:0][BATCH_DEPTH:0][OWED_W-1:0] lane_bound;

  // Add up the events each lane owes to the queued batches and the open sample
  typedef logic [NUM_LANES-1:0][COUNT_W-1:0] batch_t;

  logic [NUM_LANES-1:0][OWED_W-1:0] owed;
  logic [OWED_W-1:0] draining_total;
  batch_t batch_view[BATCH_DEPTH];
  batch_t batch_step[BATCH_DEPTH];

  // Rotate the batch FIFO so that its head comes first
  always_comb begin
    for (int b = 0; b < BATCH_DEPTH; b++) batch_view[b] = u_queue.u_batches.entries[b];
    for (int i = 0; i < BATCH_PTR_W; i++) begin
      batch_step = batch_view;
      if (u_queue.u_batches.read_ptr[i]) begin
        for (int b = 0; b < BATCH_DEPTH; b++) batch_view[b] = batch_step[(b+(1<<i))%BATCH_DEPTH];
      end
    end
  end

  always_comb begin
    draining_total = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      owed[l] = lane_bound[l][BATCH_DEPTH] + OWED_W'(u_queue.sample_count_q[l]);
      draining_total = draining_total + OWED_W'(u_queue.remaining_q[l]);
    end
  end

  // Step a pointer forward with the wrap of its FIFO
  function automatic int wrap(input int pointer, input int step, input int depth);
    return (pointer + step >= depth) ? pointer + step - depth : pointer + step;
  endfunction

  // Keep every FIFO's pointers in step with its level, and every count within a lane's channels
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_state
    always_comb begin
      if (started && rst_n) begin
        a_lane_level : assert (u_queue.lane_level[l] <= LANE_DEPTH);
        a_lane_pointers :
        assert (wrap(
            int'(u_queue.g_lane[l].u_fifo.read_ptr), int'(u_queue.lane_level[l]), LANE_DEPTH
        ) == int'(u_queue.g_lane[l].u_fifo.write_ptr));
        a_lane_read_ptr : assert (u_queue.g_lane[l].u_fifo.read_ptr <= LANE_PTR_W'(LANE_DEPTH - 1));
        a_sample_count : assert (u_queue.sample_count_q[l] <= COUNT_W'(CHANNELS_PER_LANE));
        if (u_queue.draining_q) begin
          a_remaining_count : assert (u_queue.remaining_q[l] <= COUNT_W'(CHANNELS_PER_LANE));
        end
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_batch_level : assert (u_queue.batch_level <= BATCH_DEPTH);
      a_batch_pointers :
      assert (wrap(
          int'(u_queue.u_batches.read_ptr), int'(u_queue.batch_level), BATCH_DEPTH
      ) == int'(u_queue.u_batches.write_ptr));
      a_batch_read_ptr : assert (u_queue.u_batches.read_ptr <= BATCH_PTR_W'(BATCH_DEPTH - 1));
    end
  end

  for (genvar b = 0; b < BATCH_DEPTH; b++) begin : g_batch_state
    logic [BATCH_TOTAL_W-1:0] sum;

    always_comb begin
      sum = '0;
      for (int l = 0; l < NUM_LANES; l++) sum = sum + BATCH_TOTAL_W'(batch_view[b][l]);
      if (started && rst_n && b < int'(u_queue.batch_level)) begin
        a_batch_nonzero : assert (sum != '0);
      end
    end

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      always_comb begin
        if (started && rst_n && b < int'(u_queue.batch_level)) begin
          a_batch_count : assert (batch_view[b][l] <= COUNT_W'(CHANNELS_PER_LANE));
        end
      end
    end
  end

  // Match each lane's level to the events it owes, and find every counted event queued
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    always_comb begin
      if (started && rst_n) begin
        a_lane_owed : assert (OWED_W'(u_queue.lane_level[l]) == owed[l]);
      end
    end
  end

  always_comb begin
    if (started && rst_n && u_queue.draining_q) begin
      a_draining_total :
      assert (OWED_W'(u_queue.total_q) == draining_total && draining_total != '0);
      a_counted_present : assert ((u_queue.select & u_queue.lane_pop_valid) == u_queue.select);
    end
  end

  // Read each lane queue from its head
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_view
    logic [LANE_DEPTH-1:0][ TAG_W-1:0] tag_step;
    logic [ BATCH_DEPTH:0][OWED_W-1:0] bound;

    assign lane_bound[l] = bound;

    // Rotate the lane FIFO so that its head comes first
    always_comb begin
      for (int k = 0; k < LANE_DEPTH; k++) begin
        slot_tag[l][k]  = u_queue.g_lane[l].u_fifo.entries[k][TAG_W-1:0];
        slot_held[l][k] = k < int'(u_queue.lane_level[l]);
      end
      for (int i = 0; i < LANE_PTR_W; i++) begin
        tag_step = slot_tag[l];
        if (u_queue.g_lane[l].u_fifo.read_ptr[i]) begin
          for (int k = 0; k < LANE_DEPTH; k++) slot_tag[l][k] = tag_step[(k+(1<<i))%LANE_DEPTH];
        end
      end
    end

    // Find where each batch's events end in the lane queue
    // Segment 0 is the draining batch, 1 to BATCH_DEPTH the queued batches, and the last the
    // open sample.
    always_comb begin
      bound[0] = u_queue.draining_q ? OWED_W'(u_queue.remaining_q[l]) : '0;
      for (int b = 0; b < BATCH_DEPTH; b++) begin
        bound[b+1] = bound[b];
        if (b < int'(u_queue.batch_level)) bound[b+1] = bound[b] + OWED_W'(batch_view[b][l]);
      end
    end
  end

  // Find the followed events in the lane queues and the output register
  logic [COPIES_W-1:0] first_count;
  logic [COPIES_W-1:0] second_count;
  logic first_queued;
  logic second_queued;
  logic [RANK_W-1:0] first_rank;
  logic [RANK_W-1:0] second_rank;
  logic [LANE_IDX_W-1:0] first_queued_lane;
  logic [SEGMENT_W-1:0] first_segment;

  logic [LANE_PTR_W-1:0] first_place;
  logic [LANE_PTR_W-1:0] second_place;
  logic [LANE_IDX_W-1:0] second_queued_lane;
  logic [SEGMENT_W-1:0] second_segment;

  always_comb begin
    first_count = COPIES_W'(out_valid && out_tag == TAG_FIRST);
    second_count = COPIES_W'(out_valid && out_tag == TAG_SECOND);
    first_queued = 1'b0;
    second_queued = 1'b0;
    first_queued_lane = '0;
    second_queued_lane = '0;
    first_place = '0;
    second_place = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < LANE_DEPTH; k++) begin
        if (slot_held[l][k] && slot_tag[l][k] == TAG_FIRST) begin
          first_count = first_count + 1'b1;
          first_queued = 1'b1;
          first_queued_lane = LANE_IDX_W'(l);
          first_place = LANE_PTR_W'(k);
        end
        if (slot_held[l][k] && slot_tag[l][k] == TAG_SECOND) begin
          second_count = second_count + 1'b1;
          second_queued = 1'b1;
          second_queued_lane = LANE_IDX_W'(l);
          second_place = LANE_PTR_W'(k);
        end
      end
    end

    // Rank each followed event by its segment, lane and place
    first_segment  = '0;
    second_segment = '0;
    for (int b = 0; b <= BATCH_DEPTH; b++) begin
      if (OWED_W'(first_place) >= lane_bound[first_queued_lane][b])
        first_segment = first_segment + 1'b1;
      if (OWED_W'(second_place) >= lane_bound[second_queued_lane][b])
        second_segment = second_segment + 1'b1;
    end
    first_rank  = {first_segment, first_queued_lane, first_place};
    second_rank = {second_segment, second_queued_lane, second_place};
  end

  // Hold each followed event in one place, the first ahead of the second
  // These invariants make the order property inductive.
  always_comb begin
    if (CHECK_ORDER && started && rst_n) begin
      a_first_count : assert (first_count == COPIES_W'(first_pushed && !first_out));
      a_second_count : assert (second_count == COPIES_W'(second_pushed && !second_out));
      a_second_after_first : assert (!second_pushed || first_pushed);
      a_second_out_after : assert (!second_out || first_out);
      a_first_out_pushed : assert (!first_out || first_pushed);
      a_second_out_pushed : assert (!second_out || second_pushed);
      if (first_queued) begin
        a_first_lane : assert (first_queued_lane == first_lane);
        a_first_open : assert ((first_segment == OPEN_SEGMENT) == first_open);
      end
      if (first_queued && second_queued) begin
        a_queue_order : assert (first_rank < second_rank);
      end
      if (out_valid && out_tag == TAG_SECOND) begin
        a_second_held : assert (first_out);
      end
    end
  end

  // Reach the second event's take and a queue full of batches
  logic lanes_full;

  always_comb begin
    lanes_full = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (u_queue.lane_level[l] != LANE_LEVEL_W'(LANE_DEPTH)) lanes_full = 1'b0;
    end
    if (CHECK_REACH && started && rst_n) begin
      c_second_taken : cover (out_take && out_tag == TAG_SECOND && first_out);
      c_both_full :
      cover (u_queue.draining_q && u_queue.batch_level == BATCH_LEVEL_W'(BATCH_DEPTH) &&
             lanes_full && first_queued && second_queued);
    end
  end

  // Keep queue order, and neither invent nor repeat an event
  always_comb begin
    if (CHECK_ORDER && started && rst_n && out_take) begin
      if (out_tag == TAG_FIRST) begin
        a_first_once : assert (first_pushed && !first_out);
      end
      if (out_tag == TAG_SECOND) begin
        a_second_once : assert (second_pushed && !second_out);
        a_dump_order : assert (first_out);
      end
    end
  end

endmodule
