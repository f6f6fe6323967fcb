// Asynchronous FIFO checker

module kg_async_fifo_chk #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 8,
    parameter  int RD_EDGES_MIN = 1,
    parameter  int RD_EDGES_MAX = 1,
    localparam int LEVEL_W      = $clog2(DEPTH) + 1
) (
    input logic               wr_clk,
    input logic               wr_rst_n,
    input logic               wr_busy,
    input logic               wr_full,
    input logic               wr_request,
    input logic               wr_settled,
    input logic               wr_peer_acknowledge,
    input logic [LEVEL_W-1:0] wr_pointer,
    input logic [LEVEL_W-1:0] wr_gray,
    input logic               wr_valid,
    input logic [  WIDTH-1:0] wr_data,
    input logic               rd_clk,
    input logic               rd_rst_n,
    input logic               rd_busy,
    input logic               rd_flush,
    input logic               rd_request,
    input logic               rd_flushing,
    input logic               rd_settled,
    input logic               rd_peer_request,
    input logic               rd_peer_acknowledge,
    input logic               rd_pop,
    input logic [LEVEL_W-1:0] rd_level,
    input logic [LEVEL_W-1:0] rd_pointer,
    input logic [LEVEL_W-1:0] rd_gray,
    input logic [  WIDTH-1:0] rd_data
);

  function automatic logic [LEVEL_W-1:0] to_gray(input logic [LEVEL_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // Keep each Gray pointer in step with its count outside a flush
  // A pointer holds its value in the first reset cycle, so it is checked once the flush has cleared it.
  a_wr_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_busy |-> wr_gray == (wr_pointer ^ (wr_pointer >> 1)));

  a_rd_gray :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_busy |-> rd_gray == (rd_pointer ^ (rd_pointer >> 1)));

  // Hold pointers at zero through a flush
  a_wr_flush_zero :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_rst_n && wr_busy |=> wr_pointer == '0 && wr_gray == '0);

  a_rd_flush_zero :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_rst_n && rd_busy |=> rd_pointer == '0 && rd_gray == '0);

  // Step each Gray pointer by one, and clear it only after the flush flag that masks the clear was sent
  // Reset cycles are checked too, because the first one must leave the pointer alone.
  a_wr_gray_step :
  assert property (@(posedge wr_clk) !wr_busy |=>
      wr_gray == $past(wr_gray) || wr_gray == to_gray($past(wr_pointer) + 1'b1));

  a_rd_gray_step :
  assert property (@(posedge rd_clk) !rd_busy |=>
      rd_gray == $past(rd_gray) || rd_gray == to_gray($past(rd_pointer) + 1'b1));

  // Hold a request until it is acknowledged after the settling time
  a_wr_request_held :
  assert property (@(posedge wr_clk) wr_request && !(wr_settled && wr_peer_acknowledge) |=> wr_request);

  a_rd_request_held :
  assert property (@(posedge rd_clk) rd_request && !(rd_settled && rd_peer_acknowledge) |=> rd_request);

  a_wr_reset_request :
  assert property (@(posedge wr_clk) !wr_rst_n |=> wr_request && !wr_settled);

  a_rd_reset_request :
  assert property (@(posedge rd_clk) !rd_rst_n |=> rd_request && !rd_settled);

  a_rd_flush_request :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_flush |=> rd_flushing);

  // Raise a request only in reset, or with the last acknowledgment seen low outside a write flush
  a_wr_request_fresh :
  assert property (@(posedge wr_clk) !wr_request ##1 wr_request |-> $past(!wr_rst_n));

  a_rd_request_fresh :
  assert property (@(posedge rd_clk) !rd_request ##1 rd_request |-> $past(
      !rd_rst_n || (!rd_peer_acknowledge && !rd_peer_request)
  ));

  // Never write a full FIFO or pop an empty one
  a_no_write_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_rst_n && wr_full && !wr_busy |=> $stable(
      wr_pointer
  ));

  a_no_pop_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |-> rd_level != '0);

  a_level_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_level <= LEVEL_W'(DEPTH));

  // Keep a copy of every write, placed by the checker's own counts of writes and reads
  // Both counts restart at a flush, as the pointers do, so a pointer that stalls or skips is seen.
  logic [WIDTH-1:0] copy[DEPTH];
  logic [LEVEL_W-1:0] write_count;
  logic [LEVEL_W-1:0] read_count;
  logic rd_read;

  assign rd_read = !rd_busy && rd_pop && rd_level != '0;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n || wr_busy) begin
      write_count <= '0;
    end else if (wr_valid && !wr_full) begin
      copy[write_count[LEVEL_W-2:0]] <= wr_data;
      write_count <= write_count + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || rd_busy) read_count <= '0;
    else if (rd_read) read_count <= read_count + 1'b1;
  end

  // Keep each pointer equal to its side's count since the last flush
  a_wr_pointer_count :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_busy |-> wr_pointer == write_count);

  a_rd_pointer_count :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_busy |-> rd_pointer == read_count);

  // Read every write once, in order and unchanged
  a_copy_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_read |-> rd_data == copy[read_count[LEVEL_W-2:0]]);

  // Number each write by the write side's flush cycles before it
  // The read side takes every word numbered below the count it sees at a flush of either side
  // as old, so a word written before a flush and read after it fails.
  int unsigned wr_flushes;
  int unsigned copy_flushes[DEPTH];
  int unsigned rd_oldest;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n || wr_busy) wr_flushes <= wr_flushes + 1;
    if (wr_rst_n && !wr_busy && wr_valid && !wr_full)
      copy_flushes[write_count[LEVEL_W-2:0]] <= wr_flushes;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || rd_flushing || rd_peer_request) rd_oldest <= wr_flushes;
  end

  a_fresh_read :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_read |-> copy_flushes[read_count[LEVEL_W-2:0]] >= rd_oldest);

  // Start the write side as in reset, as the flush proof does, so that neither check below is X in
  // four-state runs before the first write edge
  logic wr_reset_edge = 1'b1;

  always_ff @(posedge wr_clk) wr_reset_edge <= !wr_rst_n;

  // Keep the clock ratio that the settling times assume while the write side is busy
  // The read edges are counted in the read domain and their count is looked at on each write edge.
  // A period is checked when the write side is out of reset at both its edges and busy between them,
  // so a clock that stops with the write side idle or in reset is not checked across the stop.
  int unsigned rd_edges;
  int unsigned wr_edge_mark;
  int unsigned rd_edges_in_period;

  always_ff @(posedge rd_clk) rd_edges <= rd_edges + 1;

  assign rd_edges_in_period = rd_edges - wr_edge_mark;

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && !wr_reset_edge && wr_busy) begin
      a_clock_ratio :
      assert (rd_edges_in_period >= RD_EDGES_MIN && rd_edges_in_period <= RD_EDGES_MAX)
      else $error("%0d read clock edges in one write clock period", rd_edges_in_period);
    end
    wr_edge_mark <= rd_edges;
  end

  // Check that the read side settles only after four write edges since its reset
  // The flush proof takes this in place of the read settling count, which gives it only while the
  // write clock keeps its ratio to the read clock. The read side may settle earlier while the write
  // side is in reset at its last edge, because that side has cleared its synchronizer and raised its
  // own request. It may also settle earlier when the write clock was stopped as the read reset ended,
  // with the write side in reset or idle, because no old echo is then on its way. A stop is a write
  // period longer than RD_EDGES_MAX read edges. The proof allows these cases and more.
  localparam int RD_SETTLE_WRITES = 4;

  int unsigned wr_ticks;
  int unsigned rd_reset_ticks;
  int unsigned wr_ticks_since_reset;
  logic        rd_reset_quiet;
  logic        rd_reset_stopped;
  logic        rd_early_settle_allowed;

  always_ff @(posedge wr_clk) wr_ticks <= wr_ticks + 1;

  // Take the write side as it stands before a write edge in the same step, which then counts as
  // one after the reset
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_reset_ticks   <= wr_ticks;
      rd_reset_quiet   <= wr_reset_edge || !wr_busy;
      rd_reset_stopped <= 1'b0;
    end else if (wr_ticks_since_reset == 0 && rd_edges_in_period >= RD_EDGES_MAX) begin
      rd_reset_stopped <= 1'b1;
    end
  end

  assign wr_ticks_since_reset = wr_ticks - rd_reset_ticks;
  assign rd_early_settle_allowed = wr_reset_edge || (rd_reset_quiet && rd_reset_stopped);

  a_rd_settle_writes :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      $rose(rd_settled) && !rd_early_settle_allowed |-> wr_ticks_since_reset >= RD_SETTLE_WRITES)
  else $error("read side settled %0d write clock edges after its reset", wr_ticks_since_reset);

  // Count settlings after four write edges, and early ones with none, in reset and after a restart
  c_rd_settle_writes :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n)
      $rose(rd_settled) && wr_ticks_since_reset >= RD_SETTLE_WRITES);

  c_rd_settle_stopped :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n)
      $rose(rd_settled) && rd_early_settle_allowed && wr_ticks_since_reset == 0);

  c_rd_settle_reset_edges :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n)
      $rose(rd_settled) && wr_reset_edge && wr_ticks_since_reset != 0 &&
      wr_ticks_since_reset < RD_SETTLE_WRITES);

  c_rd_settle_restart :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n)
      $rose(rd_settled) && !wr_reset_edge && rd_early_settle_allowed && wr_ticks_since_reset != 0 &&
      wr_ticks_since_reset < RD_SETTLE_WRITES);

  c_flush_done :
  cover property (@(posedge rd_clk) disable iff (!rd_rst_n) $fell(rd_busy));

endmodule
