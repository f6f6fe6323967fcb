// Round-robin pick proof harness

module kg_rr_pick_formal #(
    parameter  int WIDTH   = 5,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int WAIT_W  = $clog2(WIDTH + 2)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ready,
    input logic [WIDTH-1:0] request
);

  logic               started = 1'b0;
  logic [INDEX_W-1:0] pointer;
  logic               found;
  logic [INDEX_W-1:0] index;
  logic               grant;
  logic [  WIDTH-1:0] waiting;
  logic [ WAIT_W-1:0] wait_count     [WIDTH];

  kg_codegen_rr_pick #(
      .WIDTH(WIDTH)
  ) u_pick (
      .request(request),
      .pointer(pointer),
      .found  (found),
      .index  (index)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Move the pointer past each grant as the code generator does
  assign grant = ready && found;

  always_ff @(posedge clk) begin
    if (!rst_n) pointer <= '0;
    else if (grant) pointer <= (index == INDEX_W'(WIDTH - 1)) ? '0 : index + 1'b1;
  end

  // Hold each request until it is granted
  always_ff @(posedge clk) begin
    if (!rst_n) waiting <= '0;
    else waiting <= request & ~(grant ? WIDTH'(1) << index : '0);
  end

  always_comb begin
    if (rst_n) assume ((waiting & ~request) == '0);
  end

  // Count cycles a request waits while the port is ready
  for (genvar client = 0; client < WIDTH; client++) begin : g_client
    always_ff @(posedge clk) begin
      if (!rst_n || !request[client] || (grant && index == INDEX_W'(client)) || !ready) begin
        wait_count[client] <= '0;
      end else begin
        wait_count[client] <= wait_count[client] + 1'b1;
      end
    end

    always_comb begin
      if (started && rst_n) begin
        a_wait_bound : assert (wait_count[client] < WAIT_W'(WIDTH));
      end
    end
  end

  // Grant only a requester, and only when one asks
  always_comb begin
    if (started && rst_n) begin
      a_found : assert (found == (request != '0));
      if (found) begin
        a_index_requested : assert (int'(index) < WIDTH && request[index]);
      end
    end
  end

endmodule
