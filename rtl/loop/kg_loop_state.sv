// Loop-state rows and generation table

module kg_loop_state
  import kg_pkg::*;
#(
    parameter int ROW_W = 453
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 read_en,
    input  channel_t             read_channel,
    output logic     [ROW_W-1:0] read_row,
    input  logic                 write_en,
    input  channel_t             write_channel,
    input  logic     [ROW_W-1:0] write_row,
    input  channel_t             lookup_channel,
    output gen_t                 lookup_gen,
    output logic                 lookup_active,
    input  logic                 table_write,
    input  channel_t             table_channel,
    input  gen_t                 table_gen,
    input  logic                 table_active
);

  localparam int TABLE_DEPTH = 2 ** CHANNEL_W;

  logic ram_en;
  logic ram_we;
  channel_t ram_addr;

  // Full power-of-two tables, so every channel number reads a defined entry
  gen_t gen_table[TABLE_DEPTH];
  logic [TABLE_DEPTH-1:0] active_table;

  // One port, write wins
  assign ram_en   = read_en || write_en;
  assign ram_we   = write_en;
  assign ram_addr = write_en ? write_channel : read_channel;

  kg_ram_1p #(
      .WIDTH(ROW_W),
      .DEPTH(MAX_CHANNELS)
  ) u_rows (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(write_row),
      .rdata(read_row)
  );

  // Generation and active bit per channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_table <= '0;
    end else if (table_write) begin
      active_table[table_channel] <= table_active;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < TABLE_DEPTH; channel++) gen_table[channel] <= '0;
    end else if (table_write) begin
      gen_table[table_channel] <= table_gen;
    end
  end

  assign lookup_gen    = gen_table[lookup_channel];
  assign lookup_active = active_table[lookup_channel];

endmodule
