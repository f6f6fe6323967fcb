// Ring DMA with raw capture

module kg_dma
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           kg_slot_if.sink                      slot,
           kg_stream_if.sink                    meas_records,
           kg_stream_if.sink                    track_records,
           kg_raw_if.sink                       raw,
           kg_decim_if.sink                     decim,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic             [    AXI_ID_W-1:0] m_axi_awid,
    output logic             [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic             [             7:0] m_axi_awlen,
    output logic             [             2:0] m_axi_awsize,
    output logic             [             1:0] m_axi_awburst,
    output logic             [             3:0] m_axi_awcache,
    output logic             [             2:0] m_axi_awprot,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    output logic             [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic             [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    input  logic             [    AXI_ID_W-1:0] m_axi_bid,
    input  logic             [             1:0] m_axi_bresp,
    input  ring_cfg_t        [   NUM_RINGS-1:0] ring_cfg,
    output ring_status_t     [   NUM_RINGS-1:0] ring_status,
    input  raw_cfg_t                            raw_cfg,
    output raw_status_t                         raw_status,
    output logic             [   NUM_RINGS-1:0] ring_event,
    output logic                                dma_error_event,
    output logic                                drop_event
);

  localparam int MAX_OUTSTANDING = 8;
  localparam int MEAS_FIFO_DEPTH = 64;
  // Hold a record of every channel, because all of them can dump in one burst. Round up to a power
  // of two, because the FIFO pointers wrap freely.
  localparam int TRACK_FIFO_DEPTH = 2 ** $clog2(NUM_CHANNELS);
  localparam int RAW_FIFO_DEPTH = 8;
  localparam int FIFO_DEPTH[NUM_RINGS] = '{MEAS_FIFO_DEPTH, TRACK_FIFO_DEPTH, RAW_FIFO_DEPTH};

  logic   [NUM_RINGS-1:0]                   in_valid;
  entry_t [NUM_RINGS-1:0]                   in_entry;
  logic   [NUM_RINGS-1:0]                   head_ready;
  logic   [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] head_addr;
  logic   [NUM_RINGS-1:0]                   head_take;
  entry_t [NUM_RINGS-1:0]                   take_entry;
  logic   [NUM_RINGS-1:0]                   wb_request;
  logic   [NUM_RINGS-1:0][  AXI_ADDR_W-1:0] wb_addr;
  logic   [NUM_RINGS-1:0][RING_INDEX_W-1:0] wb_index;
  logic   [NUM_RINGS-1:0]                   wb_take;
  logic   [NUM_RINGS-1:0]                   resp_valid;
  logic                                     resp_writeback;
  logic   [          1:0]                   resp_code;
  logic   [NUM_RINGS-1:0]                   halt_event;
  logic   [NUM_RINGS-1:0]                   ring_drop_event;
  logic                                     raw_block_valid;
  entry_t                                   raw_block;

  // Never stall a producer
  assign meas_records.ready  = 1'b1;
  assign track_records.ready = 1'b1;

  // Build raw blocks
  kg_raw_capture u_raw_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .raw        (raw),
      .decim      (decim),
      .cfg        (raw_cfg),
      .status     (raw_status),
      .block_valid(raw_block_valid),
      .block      (raw_block)
  );

  // Feed the rings
  assign in_valid[RING_MEAS]  = meas_records.valid;
  assign in_entry[RING_MEAS]  = meas_records.data;
  assign in_valid[RING_TRACK] = track_records.valid;
  assign in_entry[RING_TRACK] = track_records.data;
  assign in_valid[RING_RAW]   = raw_block_valid;
  assign in_entry[RING_RAW]   = raw_block;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    kg_dma_ring #(
        .DEPTH          (FIFO_DEPTH[ring]),
        .MAX_OUTSTANDING(MAX_OUTSTANDING)
    ) u_ring (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (ring_cfg[ring]),
        .in_valid      (in_valid[ring]),
        .in_entry      (in_entry[ring]),
        .head_ready    (head_ready[ring]),
        .head_addr     (head_addr[ring]),
        .head_take     (head_take[ring]),
        .take_entry    (take_entry[ring]),
        .wb_request    (wb_request[ring]),
        .wb_addr       (wb_addr[ring]),
        .wb_index      (wb_index[ring]),
        .wb_take       (wb_take[ring]),
        .resp_valid    (resp_valid[ring]),
        .resp_writeback(resp_writeback),
        .resp_code     (resp_code),
        .status        (ring_status[ring]),
        .ring_event    (ring_event[ring]),
        .halt_event    (halt_event[ring]),
        .drop_event    (ring_drop_event[ring])
    );
  end

  // Share the master
  kg_dma_writer #(
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_ready    (head_ready),
      .head_addr     (head_addr),
      .head_take     (head_take),
      .take_entry    (take_entry),
      .wb_request    (wb_request),
      .wb_addr       (wb_addr),
      .wb_index      (wb_index),
      .wb_take       (wb_take),
      .resp_valid    (resp_valid),
      .resp_writeback(resp_writeback),
      .resp_code     (resp_code),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  // Merge the events
  assign dma_error_event = |halt_event;
  assign drop_event = |ring_drop_event;

endmodule
