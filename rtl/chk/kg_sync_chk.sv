// Secondary-code synchronizer checker

module kg_sync_chk
  import kg_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     req_valid,
    input logic                                     req_ready,
    input logic                                     res_valid,
    input logic                                     res_ready,
    input sync_result_t                             res_data,
    input logic                                     sec_en,
    input logic         [SEC_STORE_ADDR_W-1:0]      sec_addr,
    input logic                                     sec_ready,
    input logic         [                 2:0]      state,
    input logic                                     feed,
    input logic         [                11:0]      fed,
    input logic         [                11:0]      feed_total,
    input logic                                     score_valid,
    input logic         [    SYNC_COUNT_W-1:0]      count,
    input logic         [    SYNC_COUNT_W-1:0]      best_score,
    input logic         [    SYNC_COUNT_W-1:0]      second_score,
    input logic         [                 1:0][6:0] stream_held,
    input logic                                     queue_valid,
    input logic                                     queue_pop
);

  // Every request ends within this many cycles of its pop unless results are held back
  localparam int SEARCH_BOUND = SECONDARY_LEN + SYNC_MAX_SIGNS + 256;
  localparam int BOUND_W = $clog2(SEARCH_BOUND + 1);

  // Load, setup, run and drain, the states that must make progress
  localparam logic [2:0] FIRST_BUSY_STATE = 3'd1;
  localparam logic [2:0] LAST_BUSY_STATE = 3'd4;

  // Cycles of a search between chips fed, and of the drain, as proved by kg_sec_sync_queue2
  localparam int FEED_GAP = 6;
  localparam int DRAIN_BOUND = 7;
  localparam logic [2:0] IDLE_STATE = 3'd0;
  localparam logic [2:0] RUN_STATE = 3'd3;
  localparam logic [2:0] DRAIN_STATE = 3'd4;

  logic [BOUND_W-1:0] search_cycles;
  logic [3:0] feed_wait;
  logic [3:0] drain_wait;

  // No transfer is taken in reset
  a_request_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);

  a_result_reset :
  assert property (@(posedge clk) !rst_n |=> !res_valid);

  // Result handshake
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ));

  // Store reads only after the fill, inside the store
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sec_en |-> sec_ready);

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) sec_en |-> sec_addr < SEC_STORE_ADDR_W'(SECONDARY_WORDS));

  // Stream buffers never overfill
  a_held_0 :
  assert property (@(posedge clk) disable iff (!rst_n) stream_held[0] <= 7'd64);

  a_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n) stream_held[1] <= 7'd64);

  // Exactly 1,800 + N - 1 chips feed the window
  a_feed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) feed |-> fed < feed_total);

  // Scores stay within the window and in order
  a_score_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid |-> best_score <= count && second_score <= best_score);

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_data.second_score <= res_data.best_score && res_data.offset < SEC_IDX_W'(SECONDARY_LEN));

  // Each search finishes in bounded time
  always_ff @(posedge clk) begin
    if (!rst_n || state < FIRST_BUSY_STATE || state > LAST_BUSY_STATE) search_cycles <= '0;
    else if (search_cycles != '1) search_cycles <= search_cycles + 1'b1;
  end

  a_search_bound :
  assert property (@(posedge clk) disable iff (!rst_n) search_cycles < BOUND_W'(SEARCH_BOUND));

  // Take the queue head as soon as the unit is idle
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == IDLE_STATE && queue_valid && sec_ready |-> queue_pop);

  // Feed a chip every few cycles of a search and end the drain in time
  always_ff @(posedge clk) begin
    if (!rst_n || state != RUN_STATE || feed) feed_wait <= '0;
    else if (feed_wait != '1) feed_wait <= feed_wait + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state != DRAIN_STATE) drain_wait <= '0;
    else if (drain_wait != '1) drain_wait <= drain_wait + 1'b1;
  end

  a_feed_gap :
  assert property (@(posedge clk) disable iff (!rst_n) feed_wait < 4'(FEED_GAP));

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_wait < 4'(DRAIN_BOUND));

  c_found :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_data.found);

  c_not_found :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && !res_data.found);

  c_inverted :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_data.polarity);

  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready);

endmodule
