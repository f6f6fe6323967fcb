// Raw capture checker

module kg_dma_raw_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       full_pending,
    input logic       take,
    input logic       block_valid,
    input logic [7:0] valid_bytes,
    input logic       source
);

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

endmodule
