// One-port RAM wrapper

module kg_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int NUM_SHAPES = 5;

  // Macro shapes, depth and width
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{256, 2048, 128, 64, 256};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{32, 39, 64, 256, 256};

  function automatic int tile_cost(input int macro_depth, input int macro_width);
    int rows;
    int cols;
    rows = (DEPTH + macro_depth - 1) / macro_depth;
    cols = (WIDTH + macro_width - 1) / macro_width;
    return rows * cols * macro_depth * macro_width;
  endfunction

  function automatic int best_shape();
    int best;
    int best_cost;
    best = 0;
    best_cost = tile_cost(SHAPE_DEPTH[0], SHAPE_WIDTH[0]);
    for (int shape = 1; shape < NUM_SHAPES; shape++) begin
      if (tile_cost(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]) < best_cost) begin
        best = shape;
        best_cost = tile_cost(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]);
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macro

    localparam int SHAPE = best_shape();
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLS * MACRO_WIDTH;

    logic [PADDED_W-1:0] wdata_padded;
    logic [(1<<ROW_W)-1:0][PADDED_W-1:0] row_rdata;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    // Split address
    assign wdata_padded = PADDED_W'(wdata);
    assign macro_addr   = addr[MACRO_ADDR_W-1:0];
    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Remember row of each read
    always_ff @(posedge clk) begin
      if (en && !we) read_row <= row_sel;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_rdata;
        logic [MACRO_WIDTH-1:0] tile_wdata;
        assign tile_wdata = wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (SHAPE)
          0: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          2: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          default:
          begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
        endcase
      end
    end

    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_no_row
      assign row_rdata[row] = '0;
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

  end

endmodule
