// DMA covers

module kg_dma_chk
  import kg_pkg::*;
  import kg_csr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input ring_cfg_t    [NUM_RINGS-1:0] ring_cfg,
    input ring_status_t [NUM_RINGS-1:0] ring_status,
    input logic                         bvalid,
    input logic                         bready,
    input logic         [          1:0] bresp
);

  logic [NUM_RINGS-1:0] ring_full;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    logic [RING_INDEX_W-1:0] write_next;

    assign write_next = (ring_status[ring].write_index + 1'b1 == ring_cfg[ring].size) ? '0 :
        ring_status[ring].write_index + 1'b1;
    assign ring_full[ring] = ring_cfg[ring].enable && ring_cfg[ring].size >= RING_INDEX_W'(2) &&
        write_next == ring_cfg[ring].read_index;
  end

  // Fill every ring up to its read index
  c_meas_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full[RING_MEAS]);

  c_track_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full[RING_TRACK]);

  c_raw_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full[RING_RAW]);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp != 2'b00);

endmodule
