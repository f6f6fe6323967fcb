// Raw capture checker

module kg_dma_raw_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        full_pending,
    input logic        take,
    input logic        block_valid,
    input logic [ 7:0] valid_bytes,
    input logic        source,
    input logic        idle,
    input logic        arm,
    input logic        arm_seen,
    input logic        cfg_continuous,
    input logic [31:0] cfg_length_blocks,
    input logic        busy,
    input logic [31:0] blocks_done
);

  logic start;
  logic empty_start;

  assign start = idle && arm && !arm_seen;
  assign empty_start = start && !cfg_continuous && cfg_length_blocks == '0;

  // Every start clears the count, and a zero-length one ends at once
  a_start_clears_count :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> blocks_done == '0);

  a_empty_start_ends :
  assert property (@(posedge clk) disable iff (!rst_n) empty_start |=> idle && !busy);

  a_busy_running :
  assert property (@(posedge clk) disable iff (!rst_n) busy == !idle);

  a_idle_no_block :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !block_valid && !take);

  // Samples of one source come at least two cycles apart
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) full_pending |-> !take);

  a_valid_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_valid |-> valid_bytes != '0 && valid_bytes <= 8'(kg_pkg::RAW_PAYLOAD_BYTES));

  // Capture a block from each source
  c_fifo_block :
  cover property (@(posedge clk) disable iff (!rst_n) block_valid && source == kg_csr_pkg::RAW_SOURCE_FIFO);

  c_decimated_block :
  cover property (@(posedge clk) disable iff (!rst_n) block_valid && source == kg_csr_pkg::RAW_SOURCE_DECIM);

  c_empty_start :
  cover property (@(posedge clk) disable iff (!rst_n) empty_start);

endmodule
