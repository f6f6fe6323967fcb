// Asynchronous FIFO flush proof harness

module kg_async_fifo_flush_formal #(
    parameter int DEPTH = 4,
    parameter int RD_EDGES_MIN = 6,
    parameter int RD_EDGES_MAX = 10,
    parameter int READ_EDGES = 2,
    parameter int RD_SETTLE_WRITES = 4,
    parameter int WR_SETTLE_WRITES = 3,
    parameter int RD_SETTLE_READS = 4,
    parameter bit CHECK_REACH = 1'b0,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int LEVEL_W = ADDR_W + 1,
    localparam int COUNT_W = LEVEL_W + 1,
    localparam int EDGES_W = $clog2(READ_EDGES + 1)
) (
    input logic clock,
    input logic wr_tick,
    input logic rd_tick,
    input logic wr_rst_n,
    input logic wr_valid,
    input logic rd_rst_n,
    input logic rd_flush,
    input logic rd_pop,
    input logic watch
);

  logic               wr_clk;
  logic               rd_clk;
  logic               wr_enable;
  logic               rd_enable;
  logic               wr_data;
  logic               rd_data;
  logic [LEVEL_W-1:0] rd_level;
  logic               rd_busy;
  logic               rd_peer_flush;
  logic               rd_overflow;
  logic               wr_started = 1'b0;
  logic               rd_started = 1'b0;
  logic               write;
  logic               read;
  logic               pick;
  logic [COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] read_count;
  logic               offered_in_reset;
  logic               watch_armed = 1'b0;
  logic               watch_in_reset;
  logic [COUNT_W-1:0] watch_index;
  logic               watch_flushed = 1'b0;
  logic               watch_old = 1'b0;
  logic               watch_read = 1'b0;
  logic [EDGES_W-1:0] rd_edges = '0;
  logic               rd_running = 1'b0;
  logic [LEVEL_W+2:0] write_word_before;
  logic [LEVEL_W+2:0] read_word_before;
  logic [        2:0] rd_reset_writes = '0;
  logic [        2:0] wr_reset_writes = '0;
  logic [        2:0] rd_reset_reads = '0;
  logic               rd_reset_quiet = 1'b0;
  logic               rd_settled_early = 1'b0;
  logic               wr_reset_edge = 1'b1;

  // Gate one global clock into the two FIFO clocks
  // The script turns each gate into a clock enable, so a step of the proof is one clock event:
  // a write edge, a read edge or both at once.
  always_latch begin
    if (!clock) begin
      wr_enable = wr_tick;
      rd_enable = rd_tick;
    end
  end

  assign wr_clk = clock & wr_enable;
  assign rd_clk = clock & rd_enable;

  kg_async_fifo #(
      .WIDTH       (1),
      .DEPTH       (DEPTH),
      .RD_EDGES_MIN(RD_EDGES_MIN),
      .RD_EDGES_MAX(RD_EDGES_MAX)
  ) u_fifo (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_flush     (rd_flush),
      .rd_pop       (rd_pop),
      .rd_data      (rd_data),
      .rd_level     (rd_level),
      .rd_busy      (rd_busy),
      .rd_peer_flush(rd_peer_flush),
      .rd_overflow  (rd_overflow)
  );

  // Keep at least READ_EDGES read edges in every write clock period
  // A read edge in the step of a write edge belongs to the period that ends there, so it is not
  // counted. A period that starts before the first read edge is free, because the write clock may
  // start before the read clock while both resets are held. No maximum is assumed, because only the
  // read settling flag relies on one, and the script cuts it.
  always_comb begin
    assume (wr_tick || rd_tick);
    if (wr_tick && rd_running) assume (rd_edges == EDGES_W'(READ_EDGES));
  end

  always_ff @(posedge clock) begin
    if (wr_tick) rd_edges <= '0;
    else if (rd_tick && rd_edges != EDGES_W'(READ_EDGES)) rd_edges <= rd_edges + 1'b1;
    if (wr_tick) rd_running <= rd_started || rd_tick;
  end

  // Count edges since each side's reset
  // A write edge in the step of a read reset edge counts as one after the reset, as in
  // kg_async_fifo_chk, and the write side's state is taken from before it.
  always_ff @(posedge clock) begin
    if (rd_tick && !rd_rst_n) rd_reset_writes <= 3'(wr_tick);
    else if (wr_tick && rd_reset_writes != 3'(RD_SETTLE_WRITES)) rd_reset_writes <= rd_reset_writes + 1'b1;
    if (rd_tick && !rd_rst_n) rd_reset_reads <= '0;
    else if (rd_tick && rd_reset_reads != 3'(RD_SETTLE_READS)) rd_reset_reads <= rd_reset_reads + 1'b1;
    if (rd_tick && !rd_rst_n) rd_reset_quiet <= wr_reset_edge || !u_fifo.wr_busy;
    if (wr_tick && !wr_rst_n) wr_reset_writes <= '0;
    else if (wr_tick && wr_reset_writes != 3'(WR_SETTLE_WRITES)) wr_reset_writes <= wr_reset_writes + 1'b1;
    if (wr_tick) wr_reset_edge <= !wr_rst_n;
  end

  // Let each settling flag rise no earlier than its side's rule allows
  // The script cuts both flags. The write side settles after WR_SETTLE_WRITES write edges, as its
  // count gives. The read side settles after RD_SETTLE_WRITES write edges, which
  // kg_async_fifo_chk asserts of its count (a_rd_settle_writes). It may also settle after
  // RD_SETTLE_READS read edges while the write side is in reset at its last edge, or when the write
  // side was in reset at its last edge or idle as the read reset ended, whatever write edges follow.
  // It then stays settled until its next reset.
  always_ff @(posedge clock) begin
    if (rd_tick && !rd_rst_n) rd_settled_early <= 1'b0;
    else if (u_fifo.rd_settled && rd_reset_writes != 3'(RD_SETTLE_WRITES)) rd_settled_early <= 1'b1;
  end

  always_comb begin
    if (u_fifo.rd_settled) begin
      assume (rd_reset_writes == 3'(RD_SETTLE_WRITES) || rd_settled_early ||
              (rd_reset_reads == 3'(RD_SETTLE_READS) && (wr_reset_edge || rd_reset_quiet)));
    end
    if (rd_settled_early) assume (u_fifo.rd_settled);
    if (u_fifo.wr_settled) assume (wr_reset_writes == 3'(WR_SETTLE_WRITES));
  end

  // Hold both resets until each side has seen an edge
  // After that a reset of either side or a read flush may start in any cycle, also inside a
  // handshake or in its tail, and last for any time.
  always_ff @(posedge wr_clk) wr_started <= 1'b1;
  always_ff @(posedge rd_clk) rd_started <= 1'b1;

  always_comb begin
    if (!wr_started || !rd_started) assume (!wr_rst_n && !rd_rst_n);
  end

  // Take a late synchronizer bit from before the latest edge of the sending clock
  // The script cuts each synchronizer's word of the previous edge, which a reset would clear, and it
  // is set here instead. Bits of one word reach the synchronizer within one read clock period of each
  // other, and the write clock rises at most once between two read edges. A late bit to the write
  // side is therefore the word before the latest read edge, and a late bit to the read side the word
  // at the previous read edge.
  always_ff @(posedge rd_clk) begin
    write_word_before <= {u_fifo.rd_gray, u_fifo.rd_flushing, u_fifo.rd_request, u_fifo.rd_peer_request};
    read_word_before  <= {u_fifo.wr_gray, u_fifo.wr_request, u_fifo.wr_peer_request, u_fifo.wr_overflow_toggle};
  end

  always_comb begin
    assume (u_fifo.u_sync_to_write.d_before == write_word_before);
    assume (u_fifo.u_sync_to_read.d_before == read_word_before);
  end

  // Mark the followed write with a one and every other write with a zero
  // The FIFO never looks at its data, so one marked word stands for any word. Storage
  // starts at zero for the same reason, so a one read back is the followed write. The
  // followed word may also be one offered in a reset cycle, which must never be stored.
  assign write            = wr_rst_n && !u_fifo.wr_busy && wr_valid && !u_fifo.wr_full;
  assign offered_in_reset = !wr_rst_n && wr_valid;
  assign read             = rd_rst_n && rd_pop && rd_level != '0;
  assign pick             = (write || offered_in_reset) && watch && !watch_armed;
  assign wr_data          = pick;

  always_comb begin
    if (!wr_started) begin
      for (int index = 0; index < DEPTH; index++) assume (u_fifo.storage[index] == 1'b0);
    end
  end

  // Count writes and reads since each side last left its flush
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n || u_fifo.wr_busy) write_count <= '0;
    else if (write) write_count <= write_count + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || rd_busy) read_count <= '0;
    else if (read) read_count <= read_count + 1'b1;
  end

  // Follow the marked write through flushes on both sides
  // A flush of the write side ends its stream. The word is old, and must never be read
  // again, once the read side also sees a flush of either side after that. The read side
  // may still read the stream until it sees the new flush.
  always_ff @(posedge wr_clk) begin
    if (!wr_started) begin
      watch_armed   <= 1'b0;
      watch_flushed <= 1'b0;
    end else if (pick) begin
      watch_armed    <= 1'b1;
      watch_in_reset <= !wr_rst_n;
      watch_flushed  <= !wr_rst_n;
      watch_index    <= write_count;
    end else if (watch_armed && (!wr_rst_n || u_fifo.wr_busy)) begin
      watch_flushed <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_started) begin
      watch_old  <= 1'b0;
      watch_read <= 1'b0;
    end else begin
      if (watch_flushed && (!rd_rst_n || u_fifo.rd_flushing || u_fifo.rd_peer_request)) begin
        watch_old <= 1'b1;
      end
      if (read && rd_data) watch_read <= 1'b1;
    end
  end

  // Check place, loss and duplication of the followed write
  // The pointer and storage checks are invariants that help the prover. A pointer holds its value
  // in the first reset cycle, so it is checked outside a flush.
  always_comb begin
    if (rd_started && wr_started) begin
      if (wr_rst_n && !u_fifo.wr_busy) begin
        a_write_pointer : assert (u_fifo.wr_pointer == write_count[LEVEL_W-1:0]);
      end
      if (rd_rst_n && !rd_busy) begin
        a_read_pointer : assert (u_fifo.rd_pointer == read_count[LEVEL_W-1:0]);
      end
      if (rd_rst_n) begin
        a_level_bound : assert (rd_level <= LEVEL_W'(DEPTH));
      end
      if (wr_tick && write && pick && !rd_busy) begin
        a_read_behind : assert (COUNT_W'(write_count - read_count) <= COUNT_W'(DEPTH));
      end
      if (rd_tick && read && rd_data) begin
        a_watch_taken : assert (!watch_in_reset);
        a_watch_place : assert (watch_armed && read_count == watch_index);
        a_watch_once : assert (!watch_read);
        a_watch_not_old : assert (!watch_old);
      end
      if (rd_tick && read && watch_armed && !watch_in_reset && !watch_flushed && !watch_read &&
          read_count == watch_index) begin
        a_watch_present : assert (rd_data);
      end
    end
  end

  for (genvar index = 0; index < DEPTH; index++) begin : g_slot
    always_comb begin
      if (rd_started && wr_started && u_fifo.storage[index]) begin
        a_marked_slot : assert (watch_armed && !watch_in_reset && ADDR_W'(index) == watch_index[ADDR_W-1:0]);
      end
    end
  end

  // Reach early settlings and a read after one
  // A settling after write edges in reset needs one such edge after the step of the read reset edge,
  // and a write edge in that step must also find wr_rst_n low. A settling after a restart follows
  // write edges out of reset.
  if (CHECK_REACH) begin : g_reach
    logic settle_fresh;
    logic settle_reset_edges;
    logic wr_edges_in_reset = 1'b0;
    logic wr_edge_after_reset = 1'b0;
    logic settled_stopped = 1'b0;
    logic settled_after_reset_edges = 1'b0;
    logic settle_restart;
    logic settled_after_restart = 1'b0;

    assign settle_fresh = rd_started && wr_started && rd_tick && rd_rst_n && u_fifo.rd_settled && !rd_settled_early;
    assign settle_reset_edges = settle_fresh && wr_edges_in_reset && wr_edge_after_reset &&
        rd_reset_writes != 3'(RD_SETTLE_WRITES);
    assign settle_restart = settle_fresh && !wr_edges_in_reset && !wr_reset_edge &&
        rd_reset_writes != '0 && rd_reset_writes != 3'(RD_SETTLE_WRITES);

    always_ff @(posedge clock) begin
      if (rd_tick && !rd_rst_n) wr_edges_in_reset <= !(wr_tick && wr_rst_n);
      else if (wr_tick && wr_rst_n) wr_edges_in_reset <= 1'b0;
      if (rd_tick && !rd_rst_n) wr_edge_after_reset <= 1'b0;
      else if (wr_tick) wr_edge_after_reset <= 1'b1;

      if (rd_tick && !rd_rst_n) begin
        settled_stopped           <= 1'b0;
        settled_after_reset_edges <= 1'b0;
        settled_after_restart     <= 1'b0;
      end else begin
        if (settle_fresh && rd_reset_writes == '0) settled_stopped <= 1'b1;
        if (settle_reset_edges) settled_after_reset_edges <= 1'b1;
        if (settle_restart) settled_after_restart <= 1'b1;
      end
    end

    always_comb begin
      if (settle_fresh && rd_reset_writes == '0) begin
        c_settle_stopped_idle : cover (!wr_reset_edge);
        c_settle_stopped_reset : cover (wr_reset_edge);
      end
      c_settle_reset_edges : cover (settle_reset_edges);
      c_settle_restart : cover (settle_restart);
      if (rd_started && wr_started && rd_tick && read && rd_data) begin
        c_stopped_read : cover (settled_stopped);
        c_reset_edges_read : cover (settled_after_reset_edges);
        c_restart_read : cover (settled_after_restart);
      end
    end
  end

endmodule
