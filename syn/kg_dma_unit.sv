// DMA for unit synthesis

module kg_dma_unit
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                slot_start,
    input  sample_n_t                           slot_sample_n,
    input  cplx_sample_t  [   NUM_ANTENNAS-1:0] slot_sample,
    input  logic          [   NUM_ANTENNAS-1:0] slot_notch_flag,
    input  logic          [CYCLE_IN_SLOT_W-1:0] slot_cycle,
    input  logic                                meas_records_valid,
    input  entry_t                              meas_records_data,
    output logic                                meas_records_ready,
    input  logic                                track_records_valid,
    input  entry_t                              track_records_data,
    output logic                                track_records_ready,
    input  logic                                raw_valid,
    input  raw_sample_t   [   NUM_ANTENNAS-1:0] raw_sample,
    input  sample_n_t                           raw_sample_n,
    input  logic                                decim_valid,
    input  decim_sample_t [   NUM_ANTENNAS-1:0] decim_sample,
    input  sample_n_t                           decim_sample_n,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic          [       AXI_ID_W-1:0] m_axi_awid,
    output logic          [     AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [                7:0] m_axi_awlen,
    output logic          [                2:0] m_axi_awsize,
    output logic          [                1:0] m_axi_awburst,
    output logic          [                3:0] m_axi_awcache,
    output logic          [                2:0] m_axi_awprot,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    output logic          [     AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [   AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    input  logic          [       AXI_ID_W-1:0] m_axi_bid,
    input  logic          [                1:0] m_axi_bresp,
    input  ring_cfg_t     [      NUM_RINGS-1:0] ring_cfg,
    output ring_status_t  [      NUM_RINGS-1:0] ring_status,
    input  raw_cfg_t                            raw_cfg,
    output raw_status_t                         raw_status,
    output logic          [      NUM_RINGS-1:0] ring_event,
    output logic                                dma_error_event,
    output logic                                drop_event
);

  // Register every port, so timing shows only paths that start and end on registers
  kg_slot_if slot ();
  kg_stream_if #(.T(entry_t)) meas_records ();
  kg_stream_if #(.T(entry_t)) track_records ();
  kg_raw_if raw ();
  kg_decim_if decim ();
  logic awready_q;
  logic wready_q;
  logic bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic [1:0] bresp_q;
  ring_cfg_t [NUM_RINGS-1:0] ring_cfg_q;
  raw_cfg_t raw_cfg_q;
  logic awvalid_d;
  logic [AXI_ID_W-1:0] awid_d;
  logic [AXI_ADDR_W-1:0] awaddr_d;
  logic [7:0] awlen_d;
  logic [2:0] awsize_d;
  logic [1:0] awburst_d;
  logic [3:0] awcache_d;
  logic [2:0] awprot_d;
  logic wvalid_d;
  logic [AXI_DATA_W-1:0] wdata_d;
  logic [AXI_DATA_W/8-1:0] wstrb_d;
  logic wlast_d;
  logic bready_d;
  ring_status_t [NUM_RINGS-1:0] ring_status_d;
  raw_status_t raw_status_d;
  logic [NUM_RINGS-1:0] ring_event_d;
  logic dma_error_d;
  logic drop_event_d;

  // Take the inputs
  always_ff @(posedge clk) begin
    slot.slot_start <= slot_start;
    slot.sample_n <= slot_sample_n;
    slot.sample <= slot_sample;
    slot.notch_flag <= slot_notch_flag;
    slot.cycle <= slot_cycle;
    meas_records.valid <= meas_records_valid;
    meas_records.data <= meas_records_data;
    track_records.valid <= track_records_valid;
    track_records.data <= track_records_data;
    raw.valid <= raw_valid;
    raw.sample <= raw_sample;
    raw.sample_n <= raw_sample_n;
    decim.valid <= decim_valid;
    decim.sample <= decim_sample;
    decim.sample_n <= decim_sample_n;
    awready_q <= m_axi_awready;
    wready_q <= m_axi_wready;
    bvalid_q <= m_axi_bvalid;
    bid_q <= m_axi_bid;
    bresp_q <= m_axi_bresp;
    ring_cfg_q <= ring_cfg;
    raw_cfg_q <= raw_cfg;
  end

  kg_dma u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot           (slot.sink),
      .meas_records   (meas_records.sink),
      .track_records  (track_records.sink),
      .raw            (raw.sink),
      .decim          (decim.sink),
      .m_axi_awvalid  (awvalid_d),
      .m_axi_awready  (awready_q),
      .m_axi_awid     (awid_d),
      .m_axi_awaddr   (awaddr_d),
      .m_axi_awlen    (awlen_d),
      .m_axi_awsize   (awsize_d),
      .m_axi_awburst  (awburst_d),
      .m_axi_awcache  (awcache_d),
      .m_axi_awprot   (awprot_d),
      .m_axi_wvalid   (wvalid_d),
      .m_axi_wready   (wready_q),
      .m_axi_wdata    (wdata_d),
      .m_axi_wstrb    (wstrb_d),
      .m_axi_wlast    (wlast_d),
      .m_axi_bvalid   (bvalid_q),
      .m_axi_bready   (bready_d),
      .m_axi_bid      (bid_q),
      .m_axi_bresp    (bresp_q),
      .ring_cfg       (ring_cfg_q),
      .ring_status    (ring_status_d),
      .raw_cfg        (raw_cfg_q),
      .raw_status     (raw_status_d),
      .ring_event     (ring_event_d),
      .dma_error_event(dma_error_d),
      .drop_event     (drop_event_d)
  );

  // Drive the outputs
  always_ff @(posedge clk) begin
    meas_records_ready <= meas_records.ready;
    track_records_ready <= track_records.ready;
    m_axi_awvalid <= awvalid_d;
    m_axi_awid <= awid_d;
    m_axi_awaddr <= awaddr_d;
    m_axi_awlen <= awlen_d;
    m_axi_awsize <= awsize_d;
    m_axi_awburst <= awburst_d;
    m_axi_awcache <= awcache_d;
    m_axi_awprot <= awprot_d;
    m_axi_wvalid <= wvalid_d;
    m_axi_wdata <= wdata_d;
    m_axi_wstrb <= wstrb_d;
    m_axi_wlast <= wlast_d;
    m_axi_bready <= bready_d;
    ring_status <= ring_status_d;
    raw_status <= raw_status_d;
    ring_event <= ring_event_d;
    dma_error_event <= dma_error_d;
    drop_event <= drop_event_d;
  end

endmodule
