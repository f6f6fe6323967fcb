// Synchronous FIFO proof harness

module kg_sync_fifo_formal #(
    parameter  int WIDTH   = 2,
    parameter  int DEPTH   = 3,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             watch
);

  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [LEVEL_W-1:0] level;
  logic               push;
  logic               pop;
  logic               started = 1'b0;
  logic               watch_armed;
  logic               watch_done;
  logic [  WIDTH-1:0] watch_data;
  logic [LEVEL_W-1:0] watch_ahead;
  logic [LEVEL_W-1:0] watch_open;

  kg_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .level     (level)
  );

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Follow one entry chosen by the solver
  // The entries ahead of it are counted as it is pushed, so it must reach the head after
  // exactly that many pops and leave with the data it came in with.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
      watch_done  <= 1'b0;
    end else if (!watch_armed && !watch_done && push && watch) begin
      watch_armed <= 1'b1;
      watch_data  <= push_data;
      watch_ahead <= level - LEVEL_W'(pop);
    end else if (watch_armed && pop) begin
      if (watch_ahead == '0) begin
        watch_armed <= 1'b0;
        watch_done  <= 1'b1;
      end else begin
        watch_ahead <= watch_ahead - 1'b1;
      end
    end
  end

  // Count cycles of open output since the followed entry was pushed
  always_ff @(posedge clk) begin
    if (!rst_n || !watch_armed) watch_open <= '0;
    else if (pop_ready) watch_open <= watch_open + 1'b1;
  end

  // Check level, presence and order
  always_comb begin
    if (started && rst_n) begin
      a_level_bound : assert (level <= LEVEL_W'(DEPTH));
      if (watch_armed) begin
        a_watch_held : assert (watch_ahead < level);
      end
      if (watch_armed) begin
        a_watch_drain : assert (int'(watch_open) + int'(watch_ahead) < DEPTH);
      end
      if (watch_armed && watch_ahead == '0) begin
        a_watch_order : assert (pop_valid && pop_data == watch_data);
      end
    end
  end

endmodule
