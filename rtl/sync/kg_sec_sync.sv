// Secondary-code synchronizer

module kg_sec_sync
  import kg_pkg::*;
  import kg_csr_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
) (
    input logic               clk,
    input logic               rst_n,
          kg_stream_if.sink   requests,
          kg_stream_if.source results,
          kg_sec_rd_if.client sec_rd,
    input loop_global_cfg_t   cfg
);

  localparam int PTR_W = 12;
  localparam int LEFT_W = SEC_IDX_W + 1;
  localparam int FEED_W = 12;
  localparam int NUM_STREAMS = 2;
  localparam int HELD_W = 7;

  typedef enum logic [2:0] {
    SYNC_IDLE  = 3'd0,
    SYNC_LOAD  = 3'd1,
    SYNC_SETUP = 3'd2,
    SYNC_RUN   = 3'd3,
    SYNC_DRAIN = 3'd4,
    SYNC_DONE  = 3'd5
  } sync_state_e;

  sync_state_e state;

  // Request queue
  logic queue_valid;
  logic queue_pop;
  sync_req_t queue_head;
  sync_req_t request;

  // Setup values
  logic [SYNC_COUNT_W-1:0] count;
  logic [SEC_IDX_W-1:0] start_idx;
  logic [PTR_W-1:0] reload_a;
  logic [PTR_W-1:0] reload_b;
  logic [PTR_W-1:0] start_a;
  logic [PTR_W-1:0] start_b;
  logic [LEFT_W-1:0] start_left;
  logic [SYNC_MAX_SIGNS-1:0] mask;
  logic [SYNC_MAX_SIGNS-1:0] insert_at;
  logic [FEED_W-1:0] feed_total;

  // Streams and window
  logic stream_start;
  logic stream_enable;
  logic [NUM_STREAMS-1:0] stream_want;
  logic [NUM_STREAMS-1:0][HELD_W-1:0] stream_held;
  logic [NUM_STREAMS-1:0] stream_grant;
  logic [NUM_STREAMS-1:0][SEC_STORE_ADDR_W-1:0] stream_addr;
  logic [NUM_STREAMS-1:0] stream_idle;
  logic [NUM_STREAMS-1:0] stream_has;
  logic [NUM_STREAMS-1:0] stream_chip;
  logic feed;
  logic feed_chip;
  logic [FEED_W-1:0] fed;
  logic [SYNC_MAX_SIGNS-1:0] window;
  logic window_valid;
  logic [SEC_IDX_W-1:0] window_offset;
  logic [SEC_IDX_W-1:0] next_offset;

  // Score
  logic score_busy;
  logic [SYNC_COUNT_W-1:0] best_score;
  logic [SYNC_COUNT_W-1:0] second_score;
  logic [SEC_IDX_W-1:0] best_offset;
  logic best_polarity;
  logic result_free;
  sync_result_t result;

  // Queue requests from the loop engine
  logic queue_push_ready;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_level;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the score limits of the loop settings are used here
  logic unused_inputs;
  assign unused_inputs = ^{queue_level, cfg.apply_delay, cfg.sync_enable, cfg.sync_signs, cfg.pullin};
  /* verilator lint_on UNUSEDSIGNAL */

  kg_sync_fifo #(
      .WIDTH($bits(sync_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(requests.valid && rst_n),
      .push_ready(queue_push_ready),
      .push_data (requests.data),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  assign requests.ready = queue_push_ready && rst_n;

  // Step through one request at a time
  assign result_free = !results.valid || results.ready;
  assign queue_pop = (state == SYNC_IDLE) && queue_valid && sec_rd.ready && (&stream_idle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SYNC_IDLE;
    end else begin
      case (state)
        SYNC_IDLE:  if (queue_pop) state <= SYNC_LOAD;
        SYNC_LOAD:  state <= SYNC_SETUP;
        SYNC_SETUP: state <= SYNC_RUN;
        SYNC_RUN:   if (feed && (fed == feed_total - 1'b1)) state <= SYNC_DRAIN;
        SYNC_DRAIN: if (!window_valid && !score_busy) state <= SYNC_DONE;
        SYNC_DONE:  if (result_free) state <= SYNC_IDLE;
        default:    state <= SYNC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) request <= queue_head;
  end

  // Clamp the sign count to 1..128 and take the start index modulo 1,800
  always_ff @(posedge clk) begin
    if (state == SYNC_LOAD) begin
      if (request.count == '0) count <= SYNC_COUNT_W'(1);
      else if (request.count > SYNC_COUNT_W'(SYNC_MAX_SIGNS))
        count <= SYNC_COUNT_W'(SYNC_MAX_SIGNS);
      else count <= request.count;
      start_idx <= (request.start_idx >= SEC_IDX_W'(SECONDARY_LEN)) ?
          request.start_idx - SEC_IDX_W'(SECONDARY_LEN) : request.start_idx;
    end
  end

  // Form the pointer reloads p - 1 and p - 1 + w
  function automatic logic [PTR_W-1:0] mod_n(input logic [PTR_W:0] value);
    return (value >= (PTR_W + 1)'(SECONDARY_N)) ? PTR_W'(value - (PTR_W + 1)'(SECONDARY_N)) : PTR_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (state == SYNC_LOAD) begin
      reload_a <= (request.sec_code.p == '0) ? PTR_W'(SECONDARY_N - 1) : PTR_W'(request.sec_code.p - 1'b1);
    end
    if (state == SYNC_SETUP) begin
      start_a    <= mod_n((PTR_W + 1)'(reload_a) + (PTR_W + 1)'(start_idx));
      reload_b   <= mod_n((PTR_W + 1)'(reload_a) + (PTR_W + 1)'(request.sec_code.w));
      start_left <= LEFT_W'(SECONDARY_LEN) - LEFT_W'(start_idx);
      feed_total <= FEED_W'(SECONDARY_LEN) + FEED_W'(count) - 1'b1;
      for (int bit_index = 0; bit_index < SYNC_MAX_SIGNS; bit_index++) begin
        mask[bit_index]      <= (bit_index < int'(count));
        insert_at[bit_index] <= (bit_index == int'(count) - 1);
      end
    end
  end

  // The b pointer starts w after the a pointer
  assign start_b = mod_n((PTR_W + 1)'(start_a) + (PTR_W + 1)'(request.sec_code.w));

  always_ff @(posedge clk) begin
    if (!rst_n) stream_start <= 1'b0;
    else stream_start <= (state == SYNC_SETUP);
  end

  assign stream_enable = (state == SYNC_RUN) && !stream_start;

  // Pointer streams a and b
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    kg_sec_sync_stream #(
        .BUFFER_BITS(64)
    ) u_stream (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (stream_start),
        .start_ptr ((stream == 0) ? start_a : start_b),
        .start_left(start_left),
        .reload_ptr((stream == 0) ? reload_a : reload_b),
        .enable    (stream_enable),
        .want      (stream_want[stream]),
        .held      (stream_held[stream]),
        .grant     (stream_grant[stream]),
        .grant_addr(stream_addr[stream]),
        .rdata     (sec_rd.rdata),
        .idle      (stream_idle[stream]),
        .has_chip  (stream_has[stream]),
        .chip      (stream_chip[stream]),
        .pop       (feed)
    );
  end

  // Read for the emptier stream, stream a on a tie
  always_comb begin
    stream_grant = '0;
    if (stream_want[0] && (!stream_want[1] || stream_held[0] <= stream_held[1]))
      stream_grant[0] = 1'b1;
    else if (stream_want[1]) stream_grant[1] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) sec_rd.en <= 1'b0;
    else sec_rd.en <= |stream_grant;
  end

  always_ff @(posedge clk) begin
    sec_rd.addr <= stream_grant[1] ? stream_addr[1] : stream_addr[0];
  end

  // Feed one chip when both pointers have one
  assign feed = stream_enable && (&stream_has);
  assign feed_chip = stream_chip[0] ^ stream_chip[1];

  always_ff @(posedge clk) begin
    if (!rst_n || stream_start) fed <= '0;
    else if (feed) fed <= fed + 1'b1;
  end

  // Shift the window down and insert the new chip at sign N - 1
  always_ff @(posedge clk) begin
    if (feed) begin
      for (int bit_index = 0; bit_index < SYNC_MAX_SIGNS; bit_index++) begin
        if (insert_at[bit_index]) window[bit_index] <= feed_chip;
        else if (bit_index < SYNC_MAX_SIGNS - 1) window[bit_index] <= window[bit_index+1];
        else window[bit_index] <= 1'b0;
      end
    end
  end

  // A full window holds hypothesis o after chip o + N - 1
  assign next_offset = SEC_IDX_W'(fed - (FEED_W'(count) - 1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n) window_valid <= 1'b0;
    else window_valid <= feed && (fed >= FEED_W'(count) - 1'b1);
  end

  always_ff @(posedge clk) begin
    if (feed) window_offset <= next_offset;
  end

  kg_sec_sync_score u_score (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (stream_start),
      .in_valid     (window_valid),
      .window       (window),
      .in_offset    (window_offset),
      .signs        (request.signs),
      .mask         (mask),
      .count        (count),
      .busy         (score_busy),
      .best_score   (best_score),
      .second_score (second_score),
      .best_offset  (best_offset),
      .best_polarity(best_polarity)
  );

  // Hold the result until the loop engine takes it
  always_comb begin
    result.channel = request.channel;
    result.gen = request.gen;
    result.found        = (best_score >= cfg.sync_threshold) && (best_score - second_score >= cfg.sync_margin);
    result.offset = best_offset;
    result.polarity = best_polarity;
    result.best_score = best_score;
    result.second_score = second_score;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results.valid <= 1'b0;
    end else begin
      if (results.ready) results.valid <= 1'b0;
      if ((state == SYNC_DONE) && result_free) results.valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == SYNC_DONE) && result_free) results.data <= result;
  end

endmodule
