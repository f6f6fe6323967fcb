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
  localparam int NUM_SHAPES = 6;
  localparam int SHAPE_W = $clog2(NUM_SHAPES);

  typedef logic [SHAPE_W-1:0] shape_t;

  // Macro shapes, depth, width and area in square microns
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{256, 2048, 128, 64, 256, 256};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{32, 39, 64, 256, 256, 34};
  localparam int SHAPE_AREA[NUM_SHAPES] = '{344, 3354, 344, 1517, 2752, 365};

  function automatic int tile_count(input shape_t shape);
    int rows;
    int cols;
    rows = (DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape];
    cols = (WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape];
    return rows * cols;
  endfunction

  function automatic int tile_bits(input shape_t shape);
    return tile_count(shape) * SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
  endfunction

  function automatic int tile_area(input shape_t shape);
    return tile_count(shape) * SHAPE_AREA[shape];
  endfunction

  // Order two shapes by padded bits, then macro area, then macro count
  function automatic bit better_shape(input shape_t shape, input shape_t best);
    if (tile_bits(shape) != tile_bits(best)) return tile_bits(shape) < tile_bits(best);
    if (tile_area(shape) != tile_area(best)) return tile_area(shape) < tile_area(best);
    return tile_count(shape) < tile_count(best);
  endfunction

  // Most shapes cost the same area per bit, so a tie on bits goes to fewer, larger macros. The
  // 64x256 macro is twice as large per bit and loses such a tie.
  function automatic int best_shape();
    int best;
    best = 0;
    for (int shape = 1; shape < NUM_SHAPES; shape++) begin
      if (better_shape(shape_t'(shape), shape_t'(best))) best = shape;
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    kg_ram_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_flops (
        .clk  (clk),
        .re   (en && !we),
        .raddr(addr),
        .rdata(rdata),
        .we   (en && we),
        .waddr(addr),
        .wdata(wdata)
    );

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
    if (ADDR_W > MACRO_ADDR_W) begin : g_wide_addr
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_narrow_addr
      assign macro_addr = MACRO_ADDR_W'(addr);
    end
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
          4: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          default:
          begin : g_256x34
            fakeram7_256x34 u_macro (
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
