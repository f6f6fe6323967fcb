// Raw capture checker

module kg_dma_raw_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       full_pending,
    input logic       take,
    input logic       block_valid,
    input logic [7:0] valid_bytes
);

  // Samples of one source come at least two cycles apart
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) full_pending |-> !take);

  a_valid_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_valid |-> valid_bytes != '0 && valid_bytes <= 8'(kg_pkg::RAW_PAYLOAD_BYTES));

endmodule
