// DMA write master checker

module kg_dma_writer_chk #(
    parameter int MAX_OUTSTANDING = 8,
    parameter int LEVEL_W = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            awvalid,
    input logic                            awready,
    input logic [  kg_pkg::AXI_ADDR_W-1:0] awaddr,
    input logic [                     7:0] awlen,
    input logic                            wvalid,
    input logic                            wready,
    input logic [  kg_pkg::AXI_DATA_W-1:0] wdata,
    input logic [kg_pkg::AXI_DATA_W/8-1:0] wstrb,
    input logic                            wlast,
    input logic                            bvalid,
    input logic                            bready,
    input logic                            tag_valid,
    input logic [             LEVEL_W-1:0] tag_level
);

  localparam int BEAT_BYTES = kg_pkg::AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  // Hold the address and data channels
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid && !awready |=> !rst_n || (awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  )));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wvalid && !wready |=> !rst_n || (wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  )));

  // Keep bursts short and inside a page
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < 8'(kg_pkg::AXI_MAX_BURST));

  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  // Bound the writes in flight
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tag_level <= LEVEL_W'(MAX_OUTSTANDING));

  // Every response belongs to an issued write
  a_response_owned :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> tag_valid);

  // Offer nothing in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready);

endmodule
