// Asynchronous FIFO with flush handshake

module kg_async_fifo #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 8,
    parameter  int RD_EDGES_MIN = 1,
    parameter  int RD_EDGES_MAX = 1,
    localparam int ADDR_W       = $clog2(DEPTH),
    localparam int LEVEL_W      = ADDR_W + 1,
    localparam int WR_SETTLE    = RD_EDGES_MIN > 1 ? 3 : 4,
    localparam int RD_SETTLE    = 4 * RD_EDGES_MAX,
    localparam int WR_SETTLE_W  = $clog2(WR_SETTLE + 1),
    localparam int RD_SETTLE_W  = $clog2(RD_SETTLE + 1)
) (
    input  logic               wr_clk,
    input  logic               wr_rst_n,
    input  logic               wr_valid,
    input  logic [  WIDTH-1:0] wr_data,
    input  logic               rd_clk,
    input  logic               rd_rst_n,
    input  logic               rd_flush,
    input  logic               rd_pop,
    output logic [  WIDTH-1:0] rd_data,
    output logic [LEVEL_W-1:0] rd_level,
    output logic               rd_busy,
    output logic               rd_peer_flush,
    output logic               rd_overflow
);

  typedef logic [LEVEL_W-1:0] pointer_t;

  function automatic pointer_t to_gray(input pointer_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic pointer_t to_binary(input pointer_t gray);
    pointer_t value;
    value[LEVEL_W-1] = gray[LEVEL_W-1];
    for (int bit_index = LEVEL_W - 2; bit_index >= 0; bit_index--) begin
      value[bit_index] = value[bit_index+1] ^ gray[bit_index];
    end
    return value;
  endfunction

  logic     [      WIDTH-1:0] storage               [DEPTH];

  // Write side state
  logic                       wr_busy;
  pointer_t                   wr_pointer;
  pointer_t                   wr_gray;
  pointer_t                   wr_rd_gray;
  logic                       wr_request;
  logic     [WR_SETTLE_W-1:0] wr_settle_count;
  logic                       wr_settled;
  logic                       wr_peer_request;
  logic                       wr_peer_flushing;
  logic                       wr_peer_acknowledge;
  logic                       wr_full;
  logic                       wr_write;
  logic                       wr_overflow_toggle;

  // Read side state
  pointer_t                   rd_pointer;
  pointer_t                   rd_gray;
  pointer_t                   rd_wr_gray;
  pointer_t                   rd_wr_pointer;
  logic                       rd_pending;
  logic                       rd_request;
  logic                       rd_flushing;
  logic                       rd_pending_next;
  logic                       rd_request_next;
  logic     [RD_SETTLE_W-1:0] rd_settle_count;
  logic                       rd_settled;
  logic                       rd_peer_request;
  logic                       rd_peer_acknowledge;
  logic                       rd_acknowledge_before;
  logic                       rd_empty;
  logic                       rd_toggle_sync;
  logic     [            1:0] rd_toggle_delay;

  // Cross pointers and handshake
  // Each side acknowledges by sending back the peer's request as its synchronizer shows it.
  kg_sync_2ff #(
      .WIDTH      (LEVEL_W + 3),
      .RESET_VALUE('0)
  ) u_sync_to_write (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    ({rd_gray, rd_flushing, rd_request, rd_peer_request}),
      .q    ({wr_rd_gray, wr_peer_flushing, wr_peer_request, wr_peer_acknowledge})
  );

  kg_sync_2ff #(
      .WIDTH      (LEVEL_W + 3),
      .RESET_VALUE('0)
  ) u_sync_to_read (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    ({wr_gray, wr_request, wr_peer_request, wr_overflow_toggle}),
      .q    ({rd_wr_gray, rd_peer_request, rd_peer_acknowledge, rd_toggle_sync})
  );

  // Write side
  // The read side's request and flush flag rise together but can be captured on different edges,
  // so either one makes the write side busy before it echoes the request.
  assign wr_busy    = wr_request | wr_peer_flushing | wr_peer_request | wr_peer_acknowledge;
  assign wr_full    = wr_gray == {~wr_rd_gray[LEVEL_W-1-:2], wr_rd_gray[LEVEL_W-3:0]};
  assign wr_settled = wr_settle_count == WR_SETTLE_W'(WR_SETTLE);
  assign wr_write   = wr_rst_n && !wr_busy && wr_valid && !wr_full;

  // Request a flush from reset until the read side answers
  // An acknowledgment is taken only once the side has settled, because until then the read side may
  // still echo a request from before the reset. WR_SETTLE covers two read clock edges and both
  // synchronizers.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_request      <= 1'b1;
      wr_settle_count <= '0;
    end else begin
      if (wr_settled && wr_peer_acknowledge) wr_request <= 1'b0;
      if (!wr_settled) wr_settle_count <= wr_settle_count + 1'b1;
    end
  end

  // Clear the pointer only once the request is on its way
  // The clear is not a Gray step and crosses in the same synchronizer word as the request, so it
  // waits one edge after the request rises. The read side then sees the request no later than the
  // new pointer while the bits of the word arrive within one read clock period of each other.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_overflow_toggle <= 1'b0;
      if (wr_request) begin
        wr_pointer <= '0;
        wr_gray    <= '0;
      end
    end else begin
      if (wr_busy) begin
        wr_pointer <= '0;
        wr_gray    <= '0;
      end else if (wr_write) begin
        wr_pointer <= wr_pointer + 1'b1;
        wr_gray    <= to_gray(wr_pointer + 1'b1);
      end

      if (!wr_busy && wr_valid && wr_full) wr_overflow_toggle <= ~wr_overflow_toggle;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_write) storage[wr_pointer[ADDR_W-1:0]] <= wr_data;
  end

  // Read side
  // A write reset drops the acknowledgment on the edge that raises the write request, and a late
  // request bit can reach the read side one edge after the drop. The side therefore stays busy for
  // one more cycle after the acknowledgment falls, so the old write pointer is never read.
  assign rd_busy = rd_flushing | rd_peer_request | rd_peer_acknowledge | rd_acknowledge_before;
  assign rd_wr_pointer = to_binary(rd_wr_gray);
  assign rd_empty = rd_busy || (rd_wr_gray == rd_gray);
  assign rd_level = rd_busy ? '0 : rd_wr_pointer - rd_pointer;
  assign rd_data = storage[rd_pointer[ADDR_W-1:0]];
  assign rd_peer_flush = rd_peer_request;
  assign rd_settled = rd_settle_count == RD_SETTLE_W'(RD_SETTLE);

  // Merge a flush into a raised request, which is then held through the flush
  // A later flush waits until the acknowledgment is seen low outside a write-side flush. A write
  // reset clears the acknowledgment for a few cycles while the old request may still be echoed after
  // it, and the write request covers that gap.
  always_comb begin
    rd_pending_next = rd_pending | rd_flush;
    rd_request_next = rd_request;
    if (rd_request) begin
      rd_pending_next = 1'b0;
      if (rd_settled && rd_peer_acknowledge && !rd_flush) rd_request_next = 1'b0;
    end else if (rd_pending_next && !rd_peer_acknowledge && !rd_peer_request) begin
      rd_pending_next = 1'b0;
      rd_request_next = 1'b1;
    end
  end

  // Request a flush from reset, and settle before taking an acknowledgment
  // Until the write clock has ticked three times after the reset, the write side may still echo a
  // request from before it, or a hole that a write reset cut into the echo may still be on its way.
  // RD_SETTLE waits for four ticks, which also covers RD_EDGES_MIN down to 2. With up to
  // RD_EDGES_MAX read edges in a write period, the fourth tick comes by read edge
  // 4 * RD_EDGES_MAX - 1.
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_pending            <= 1'b0;
      rd_request            <= 1'b1;
      rd_flushing           <= 1'b1;
      rd_settle_count       <= '0;
      rd_acknowledge_before <= 1'b0;
    end else begin
      rd_pending            <= rd_pending_next;
      rd_request            <= rd_request_next;
      rd_flushing           <= rd_pending_next | rd_request_next;
      rd_acknowledge_before <= rd_peer_acknowledge;
      if (!rd_settled) rd_settle_count <= rd_settle_count + 1'b1;
    end
  end

  // Clear the pointer one edge after the flush flag rises, as on the write side
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      if (rd_flushing) begin
        rd_pointer <= '0;
        rd_gray    <= '0;
      end
    end else if (rd_busy) begin
      rd_pointer <= '0;
      rd_gray    <= '0;
    end else if (rd_pop && !rd_empty) begin
      rd_pointer <= rd_pointer + 1'b1;
      rd_gray    <= to_gray(rd_pointer + 1'b1);
    end
  end

  // Count overflows on the read side
  // The toggle is looked at two cycles late, so the flush that a write reset raises
  // is already seen and masks the toggle's return to zero.
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_toggle_delay <= '0;
      rd_overflow     <= 1'b0;
    end else begin
      rd_toggle_delay <= {rd_toggle_delay[0], rd_toggle_sync};
      rd_overflow     <= !rd_busy && (rd_toggle_delay[0] != rd_toggle_delay[1]);
    end
  end

endmodule
