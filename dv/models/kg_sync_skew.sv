// Synchronizer skew model

module kg_sync_skew #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d
);

  // The test sets these: the bits late on every edge, the chance of a bit being late on any edge,
  // and how much later a late bit arrives
  logic        [WIDTH-1:0] late_mask = '0;
  int unsigned             late_percent = 0;
  realtime                 late_delay = 0.0;

  logic        [WIDTH-1:0] late;
  logic        [WIDTH-1:0] earlier;
  logic        [WIDTH-1:0] meta;
  logic        [WIDTH-1:0] q;
  longint                  late_edges = 0;
  realtime                 change_time      [$];
  logic        [WIDTH-1:0] change_value     [$];

  // Log each change of the input
  always @(d) begin
    change_time.push_back($realtime);
    change_value.push_back(d);
  end

  // Find the input as it was a time ago
  function automatic logic [WIDTH-1:0] value_at(input realtime when);
    logic [WIDTH-1:0] value;
    value = change_value.size() > 0 ? change_value[0] : RESET_VALUE;
    for (int index = 0; index < change_time.size(); index++) begin
      if (change_time[index] <= when) value = change_value[index];
    end
    return value;
  endfunction

  // Capture late bits as they were late_delay before the edge
  always @(posedge clk) begin
    while (change_time.size() > 1 && change_time[1] <= $realtime - late_delay) begin
      void'(change_time.pop_front());
      void'(change_value.pop_front());
    end
    late = late_mask;
    for (int k = 0; k < WIDTH; k++) begin
      if (late_percent != 0 && $urandom_range(99) < late_percent) late[k] = 1'b1;
    end
    earlier = value_at($realtime - late_delay);
    if (!rst_n) begin
      meta <= RESET_VALUE;
      q    <= RESET_VALUE;
    end else begin
      if ((late & (d ^ earlier)) != '0) late_edges++;
      meta <= (late & earlier) | (~late & d);
      q    <= meta;
    end
  end

  // Drive the synchronizer's output from the model
  initial force kg_sync_2ff.q = q;

endmodule
