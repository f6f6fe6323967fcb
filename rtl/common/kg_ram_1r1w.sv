// One-read one-write RAM wrapper

module kg_ram_1r1w #(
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

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int MACRO_WIDTH = 64;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    kg_ram_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_flops (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );

  end else begin : g_macro

    // Deep arrays take the 128-entry register file
    localparam int MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLS * MACRO_WIDTH;

    logic [PADDED_W-1:0] wdata_padded;
    logic [(1<<ROW_W)-1:0][PADDED_W-1:0] row_rdata;
    logic [ROW_W-1:0] read_sel;
    logic [ROW_W-1:0] write_sel;
    logic [ROW_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;

    // Widen short addresses, because an array under 64 entries still takes a 64-entry macro
    assign macro_raddr  = MACRO_ADDR_W'(raddr);
    assign macro_waddr  = MACRO_ADDR_W'(waddr);

    // Split addresses
    assign wdata_padded = PADDED_W'(wdata);
    if (ROWS > 1) begin : g_rows
      assign read_sel  = ROW_W'(raddr >> MACRO_ADDR_W);
      assign write_sel = ROW_W'(waddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign read_sel  = '0;
      assign write_sel = '0;
    end

    // Remember row of each read
    always_ff @(posedge clk) begin
      if (re) read_row <= read_sel;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_we;
      assign row_re = re && (read_sel == ROW_W'(row));
      assign row_we = we && (write_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_no_row
      assign row_rdata[row] = '0;
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

  end

endmodule
