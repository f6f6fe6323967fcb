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

  // Add up the events each lane owes to the queued batches and the open sample
  localparam int BATCH_PTR_W = (BATCH_DEPTH > 1) ? $clog2(BATCH_DEPTH) : 1;
  localparam int OWED_W = 8;

  logic [NUM_LANES-1:0][OWED_W-1:0] owed;
  logic [OWED_W-1:0] draining_total;
  logic [BATCH_PTR_W-1:0] batch_index;

  always_comb begin
    draining_total = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      owed[l] = OWED_W'(u_queue.sample_count_q[l]);
      if (u_queue.draining_q) owed[l] = owed[l] + OWED_W'(u_queue.remaining_q[l]);
      draining_total = draining_total + OWED_W'(u_queue.remaining_q[l]);
      batch_index = u_queue.u_batches.read_ptr;
      for (int b = 0; b < BATCH_DEPTH; b++) begin
        if (b < int'(u_queue.batch_level))
          owed[l] = owed[l] + OWED_W'(u_queue.u_batches.entries[batch_index][l*COUNT_W+:COUNT_W]);
        batch_index = (batch_index == BATCH_PTR_W'(BATCH_DEPTH - 1)) ? '0 : batch_index + 1'b1;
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
  localparam int LANE_PTR_W = (LANE_DEPTH > 1) ? $clog2(LANE_DEPTH) : 1;
  localparam int LANE_LEVEL_W = $clog2(LANE_DEPTH + 1);
  localparam int BATCH_LEVEL_W = $clog2(BATCH_DEPTH + 1);
  localparam int SEGMENT_W = $clog2(BATCH_DEPTH + 2);
  localparam int RANK_W = SEGMENT_W + LANE_IDX_W + LANE_PTR_W;
  localparam int COPIES_W = $clog2(NUM_LANES * LANE_DEPTH + 2);
  localparam logic [SEGMENT_W-1:0] OPEN_SEGMENT = SEGMENT_W'(BATCH_DEPTH + 1);

  logic [NUM_LANES-1:0][LANE_DEPTH-1:0][TAG_W-1:0] slot_tag;
  logic [NUM_LANES-1:0][LANE_DEPTH-1:0] slot_held;
  logic [NUM_LANES-1:0][LANE_DEPTH-1:0][SEGMENT_W-1:0] slot_segment;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_view
    logic [LANE_PTR_W-1:0] slot_index;
    logic [BATCH_DEPTH:0][OWED_W-1:0] bound;
    logic [BATCH_PTR_W-1:0] bound_index;

    always_comb begin
      slot_index = u_queue.g_lane[l].u_fifo.read_ptr;
      for (int k = 0; k < LANE_DEPTH; k++) begin
        slot_tag[l][k] = u_queue.g_lane[l].u_fifo.entries[slot_index][TAG_W-1:0];
        slot_held[l][k] = k < int'(u_queue.lane_level[l]);
        slot_index = (slot_index == LANE_PTR_W'(LANE_DEPTH - 1)) ? '0 : slot_index + 1'b1;
      end
    end

    // Find where each batch's events end in the lane queue
    // Segment 0 is the draining batch, 1 to BATCH_DEPTH the queued batches, and the last the
    // open sample.
    always_comb begin
      bound[0] = u_queue.draining_q ? OWED_W'(u_queue.remaining_q[l]) : '0;
      bound_index = u_queue.u_batches.read_ptr;
      for (int b = 0; b < BATCH_DEPTH; b++) begin
        bound[b+1] = bound[b];
        if (b < int'(u_queue.batch_level))
          bound[b+1] = bound[b] + OWED_W'(u_queue.u_batches.entries[bound_index][l*COUNT_W+:COUNT_W]);
        bound_index = (bound_index == BATCH_PTR_W'(BATCH_DEPTH - 1)) ? '0 : bound_index + 1'b1;
      end
      for (int k = 0; k < LANE_DEPTH; k++) begin
        slot_segment[l][k] = '0;
        for (int s = 0; s <= BATCH_DEPTH; s++) begin
          if (OWED_W'(k) >= bound[s]) slot_segment[l][k] = slot_segment[l][k] + 1'b1;
        end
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

  always_comb begin
    first_count = COPIES_W'(out_valid && out_tag == TAG_FIRST);
    second_count = COPIES_W'(out_valid && out_tag == TAG_SECOND);
    first_queued = 1'b0;
    second_queued = 1'b0;
    first_rank = '0;
    second_rank = '0;
    first_queued_lane = '0;
    first_segment = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < LANE_DEPTH; k++) begin
        if (slot_held[l][k] && slot_tag[l][k] == TAG_FIRST) begin
          first_count = first_count + 1'b1;
          first_queued = 1'b1;
          first_rank = {slot_segment[l][k], LANE_IDX_W'(l), LANE_PTR_W'(k)};
          first_queued_lane = LANE_IDX_W'(l);
          first_segment = slot_segment[l][k];
        end
        if (slot_held[l][k] && slot_tag[l][k] == TAG_SECOND) begin
          second_count  = second_count + 1'b1;
          second_queued = 1'b1;
          second_rank   = {slot_segment[l][k], LANE_IDX_W'(l), LANE_PTR_W'(k)};
        end
      end
    end
  end

  // Hold each followed event in one place, the first ahead of the second
  // These invariants make the order property inductive.
  always_comb begin
    if (CHECK_ORDER && started && rst_n) begin
      a_first_count : assert (first_count == COPIES_W'(first_pushed && !first_out));
      a_second_count : assert (second_count == COPIES_W'(second_pushed && !second_out));
      a_second_after_first : assert (!second_pushed || first_pushed);
      a_second_out_after : assert (!second_out || first_out);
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
