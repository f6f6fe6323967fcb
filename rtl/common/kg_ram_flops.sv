// Flop RAM array

module kg_ram_flops #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] mem_read[1<<ADDR_W];
  logic write_in_range;

  // Read zero past the last entry, so that no address reads past the end of the array
  for (genvar entry = 0; entry < (1 << ADDR_W); entry++) begin : g_read
    if (entry < DEPTH) begin : g_entry
      assign mem_read[entry] = mem[entry];
    end else begin : g_spare
      assign mem_read[entry] = '0;
    end
  end

  // Drop writes past the last entry
  if (DEPTH < (1 << ADDR_W)) begin : g_write_guard
    assign write_in_range = (waddr < ADDR_W'(DEPTH));
  end else begin : g_no_write_guard
    assign write_in_range = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= mem_read[raddr];
  end

  always_ff @(posedge clk) begin
    if (we && write_in_range) mem[waddr] <= wdata;
  end

endmodule
