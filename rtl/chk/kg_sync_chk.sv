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
    input logic         [                 1:0][6:0] stream_held
);

  // Every request ends within this many cycles of its pop unless results are held back
  localparam int SEARCH_BOUND = SECONDARY_LEN + SYNC_MAX_SIGNS + 256;
  localparam int BOUND_W = $clog2(SEARCH_BOUND + 1);

  // Load, setup, run and drain, the states that must make progress
  localparam logic [2:0] FIRST_BUSY_STATE = 3'd1;
  localparam logic [2:0] LAST_BUSY_STATE = 3'd4;

  logic [BOUND_W-1:0] search_cycles;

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

  c_found :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_data.found);

  c_not_found :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && !res_data.found);

  c_inverted :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_data.polarity);

  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready);

endmodule
