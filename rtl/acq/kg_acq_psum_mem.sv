// Partial-sum buffers

module kg_acq_psum_mem
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
#(
    localparam int ROW_HYPS = 8,
    localparam int GROUPS   = NUM_HYPOTHESES / ROW_HYPS,
    localparam int DEPTH    = ACQ_MS_PER_SNAPSHOT * GROUPS,
    localparam int ADDR_W   = $clog2(DEPTH),
    localparam int ROW_W    = ROW_HYPS * 2 * PSUM_W,
    localparam int ROW_SLOT_W = $clog2(ROW_HYPS)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
           kg_acq_psum_if.backend                        psum,
    output logic                  [    PSUM_BUFFERS-1:0] buf_free,
    input  logic                                         read_en,
    input  logic                                         read_buffer,
    input  logic                  [        ACQ_MS_W-1:0] read_ms,
    input  logic                  [HYP_W-ROW_SLOT_W-1:0] read_group,
    output psum_t                 [        ROW_HYPS-1:0] read_row,
    input  logic                                         release_en,
    input  logic                                         release_buffer
);


  psum_t [ROW_HYPS-1:0] assembly;
  logic row_last;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [PSUM_BUFFERS-1:0] busy;
  logic [PSUM_BUFFERS-1:0][ROW_W-1:0] rdata;
  logic read_en_q;
  logic read_buffer_q;
  logic rdata_buffer;

  function automatic logic [ADDR_W-1:0] row_addr(input logic [ACQ_MS_W-1:0] ms,
                                                 input logic [HYP_W-ROW_SLOT_W-1:0] group);
    return ADDR_W'(ms) * ADDR_W'(GROUPS) + ADDR_W'(group);
  endfunction

  // Gather a row of consecutive hypotheses
  always_ff @(posedge clk) begin
    if (psum.valid) begin
      assembly[psum.hyp[ROW_SLOT_W-1:0]] <= psum.data;
    end
  end

  assign row_last   = psum.valid && (&psum.hyp[ROW_SLOT_W-1:0]);
  assign write_addr = row_addr(psum.ms, psum.hyp[HYP_W-1:ROW_SLOT_W]);
  assign read_addr  = row_addr(read_ms, read_group);

  // One macro set per buffer
  for (genvar buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin : g_buffer
    logic write_next;
    logic read_next;
    logic ram_en;
    logic ram_we;
    logic [ADDR_W-1:0] ram_addr;

    assign write_next = row_last && (psum.buffer == 1'(buffer));
    assign read_next  = read_en && (read_buffer == 1'(buffer));

    // Drive the macro pins from registers. The address net of each buffer reaches every macro of
    // the buffer, so no logic may sit in front of it. Reads take one cycle more for this.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_en <= 1'b0;
        ram_we <= 1'b0;
      end else begin
        ram_en <= write_next || read_next;
        ram_we <= write_next;
      end
    end

    always_ff @(posedge clk) begin
      if (write_next) begin
        ram_addr <= write_addr;
      end else if (read_next) begin
        ram_addr <= read_addr;
      end
    end

    kg_ram_1p #(
        .WIDTH(ROW_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(assembly),
        .rdata(rdata[buffer])
    );
  end

  // Follow the buffer of each read to its data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en_q <= 1'b0;
    end else begin
      read_en_q <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) read_buffer_q <= read_buffer;
    if (read_en_q) rdata_buffer <= read_buffer_q;
  end

  assign read_row = rdata[rdata_buffer];

  // Track buffers from first write to release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin
        if (psum.valid && psum.buffer == 1'(buffer)) begin
          busy[buffer] <= 1'b1;
        end else if (release_en && release_buffer == 1'(buffer)) begin
          busy[buffer] <= 1'b0;
        end
      end
    end
  end

  assign buf_free = ~busy;

endmodule
