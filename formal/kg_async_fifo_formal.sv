// Asynchronous FIFO proof harness

module kg_async_fifo_formal #(
    parameter  int WIDTH   = 2,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH) + 1,
    localparam int COUNT_W = LEVEL_W + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_flush,
    input logic             rd_pop,
    input logic             watch
);

  logic [  WIDTH-1:0] rd_data;
  logic [LEVEL_W-1:0] rd_level;
  logic               rd_busy;
  logic               rd_peer_flush;
  logic               rd_overflow;
  logic               wr_started = 1'b0;
  logic               rd_started = 1'b0;
  logic               write;
  logic               read;
  logic [COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] read_count;
  logic               watch_armed;
  logic [COUNT_W-1:0] watch_index;
  logic [  WIDTH-1:0] watch_data;
  logic               watch_read;

  kg_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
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

  // Hold both resets until each side has seen an edge, then run without a flush
  always_ff @(posedge wr_clk) wr_started <= 1'b1;
  always_ff @(posedge rd_clk) rd_started <= 1'b1;

  always_comb begin
    assume (wr_rst_n == (wr_started && rd_started));
    assume (rd_rst_n == (wr_started && rd_started));
    assume (!rd_flush);
  end

  // Count writes taken and reads made
  assign write = wr_rst_n && wr_valid && !u_fifo.wr_full && !u_fifo.wr_busy;
  assign read  = rd_pop && rd_level != '0;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) write_count <= '0;
    else if (write) write_count <= write_count + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) read_count <= '0;
    else if (read) read_count <= read_count + 1'b1;
  end

  // Follow one write chosen by the solver
  // Its place in the write order must be its place in the read order, with its data.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      watch_armed <= 1'b0;
    end else if (!watch_armed && write && watch) begin
      watch_armed <= 1'b1;
      watch_index <= write_count;
      watch_data  <= wr_data;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) watch_read <= 1'b0;
    else if (watch_armed && read && read_count == watch_index) watch_read <= 1'b1;
  end

  // Check level, counts and order
  always_comb begin
    if (wr_rst_n && rd_rst_n) begin
      a_level_bound : assert (rd_level <= LEVEL_W'(DEPTH));
      a_read_after_write : assert (COUNT_W'(write_count - read_count) <= COUNT_W'(DEPTH));
      if (!u_fifo.wr_busy) begin
        a_write_pointer : assert (u_fifo.wr_pointer == write_count[LEVEL_W-1:0]);
      end
      if (!rd_busy) begin
        a_read_pointer : assert (u_fifo.rd_pointer == read_count[LEVEL_W-1:0]);
      end
      if (watch_armed && !watch_read) begin
        a_watch_held :
        assert (COUNT_W'(watch_index - read_count) < COUNT_W'(write_count - read_count));
        a_watch_stored : assert (u_fifo.storage[watch_index[LEVEL_W-2:0]] == watch_data);
      end
      if (watch_armed && !watch_read && read_count == watch_index && rd_level != '0) begin
        a_watch_order : assert (rd_data == watch_data);
      end
    end
  end

endmodule
