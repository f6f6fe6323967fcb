// Asynchronous FIFO with flush handshake

module kg_async_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 8,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int LEVEL_W = ADDR_W + 1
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

  logic     [WIDTH-1:0] storage             [DEPTH];

  // Write side state
  logic                 wr_busy;
  pointer_t             wr_pointer;
  pointer_t             wr_gray;
  pointer_t             wr_rd_gray;
  logic                 wr_pending;
  logic                 wr_request;
  logic                 wr_flushing;
  logic                 wr_acknowledge;
  logic                 wr_pending_next;
  logic                 wr_request_next;
  logic                 wr_peer_request;
  logic                 wr_peer_flushing;
  logic                 wr_peer_acknowledge;
  logic                 wr_peer_valid;
  logic                 wr_full;
  logic                 wr_overflow_toggle;

  // Read side state
  pointer_t             rd_pointer;
  pointer_t             rd_gray;
  pointer_t             rd_wr_gray;
  pointer_t             rd_wr_pointer;
  logic                 rd_pending;
  logic                 rd_request;
  logic                 rd_flushing;
  logic                 rd_acknowledge;
  logic                 rd_pending_next;
  logic                 rd_request_next;
  logic                 rd_peer_request;
  logic                 rd_peer_flushing;
  logic                 rd_peer_acknowledge;
  logic                 rd_peer_valid;
  logic                 rd_empty;
  logic                 rd_toggle_sync;
  logic     [      1:0] rd_toggle_delay;

  // Cross pointers and handshake
  // The last bit of each synchronizer is a constant one, which marks the other bits as the peer's
  // real values once a reset has cleared the synchronizer.
  kg_sync_2ff #(
      .WIDTH      (LEVEL_W + 4),
      .RESET_VALUE('0)
  ) u_sync_to_write (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    ({rd_gray, rd_request, rd_flushing, rd_acknowledge, 1'b1}),
      .q    ({wr_rd_gray, wr_peer_request, wr_peer_flushing, wr_peer_acknowledge, wr_peer_valid})
  );

  kg_sync_2ff #(
      .WIDTH      (LEVEL_W + 5),
      .RESET_VALUE('0)
  ) u_sync_to_read (
      .clk(rd_clk),
      .rst_n(rd_rst_n),
      .d({wr_gray, wr_request, wr_flushing, wr_acknowledge, wr_overflow_toggle, 1'b1}),
      .q({
        rd_wr_gray,
        rd_peer_request,
        rd_peer_flushing,
        rd_peer_acknowledge,
        rd_toggle_sync,
        rd_peer_valid
      })
  );

  // Write side
  assign wr_busy = wr_flushing | wr_acknowledge | wr_peer_flushing | wr_peer_acknowledge;
  assign wr_full = wr_gray == {~wr_rd_gray[LEVEL_W-1-:2], wr_rd_gray[LEVEL_W-3:0]};

  // Raise a request once the last acknowledgment is seen low
  always_comb begin
    wr_pending_next = wr_pending | !wr_rst_n;
    wr_request_next = wr_request;
    if (wr_request) begin
      wr_pending_next = 1'b0;
      if (wr_peer_valid && wr_peer_acknowledge && wr_rst_n) wr_request_next = 1'b0;
    end else if (wr_pending_next && wr_peer_valid && !wr_peer_acknowledge) begin
      wr_pending_next = 1'b0;
      wr_request_next = 1'b1;
    end
  end

  // Hold the request and acknowledgment through a reset
  // A one-sided reset must leave the handshake where it was, so that the peer never sees a request
  // or an acknowledgment drop out of turn. A request raised before the reset answers for it too,
  // because the peer stays busy while it sees the request.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_pending  <= 1'b1;
      wr_flushing <= 1'b1;
    end else begin
      wr_pending  <= wr_pending_next;
      wr_flushing <= wr_pending_next | wr_request_next;
    end
    wr_request <= wr_request_next;
    if (wr_peer_valid) wr_acknowledge <= wr_peer_request;
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_pointer         <= '0;
      wr_gray            <= '0;
      wr_overflow_toggle <= 1'b0;
    end else begin
      if (wr_busy) begin
        wr_pointer <= '0;
        wr_gray    <= '0;
      end else if (wr_valid && !wr_full) begin
        wr_pointer <= wr_pointer + 1'b1;
        wr_gray    <= to_gray(wr_pointer + 1'b1);
      end

      if (!wr_busy && wr_valid && wr_full) wr_overflow_toggle <= ~wr_overflow_toggle;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_busy && wr_valid && !wr_full) storage[wr_pointer[ADDR_W-1:0]] <= wr_data;
  end

  // Read side
  assign rd_busy       = rd_flushing | rd_acknowledge | rd_peer_flushing | rd_peer_acknowledge;
  assign rd_wr_pointer = to_binary(rd_wr_gray);
  assign rd_empty      = rd_busy || (rd_wr_gray == rd_gray);
  assign rd_level      = rd_busy ? '0 : rd_wr_pointer - rd_pointer;
  assign rd_data       = storage[rd_pointer[ADDR_W-1:0]];
  assign rd_peer_flush = rd_peer_flushing;

  // Merge a flush into a raised request, which is then held through the flush
  always_comb begin
    rd_pending_next = rd_pending | rd_flush | !rd_rst_n;
    rd_request_next = rd_request;
    if (rd_request) begin
      rd_pending_next = 1'b0;
      if (rd_peer_valid && rd_peer_acknowledge && rd_rst_n && !rd_flush) rd_request_next = 1'b0;
    end else if (rd_pending_next && rd_peer_valid && !rd_peer_acknowledge) begin
      rd_pending_next = 1'b0;
      rd_request_next = 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_pending  <= 1'b1;
      rd_flushing <= 1'b1;
    end else begin
      rd_pending  <= rd_pending_next;
      rd_flushing <= rd_pending_next | rd_request_next;
    end
    rd_request <= rd_request_next;
    if (rd_peer_valid) rd_acknowledge <= rd_peer_request;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_pointer <= '0;
      rd_gray    <= '0;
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
