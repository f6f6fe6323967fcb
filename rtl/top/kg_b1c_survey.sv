// Survey build top

module kg_b1c_survey
  import kg_pkg::*;
(
    input  logic                     clk_core,
    input  logic                     rst_core_n,
    input  logic                     ant0_clk,
    input  logic                     ant0_rst_n,
    input  logic [              3:0] ant0_i,
    input  logic [              3:0] ant0_q,
    output logic [       GAIN_W-1:0] ant0_gain,
    input  logic                     ant1_clk,
    input  logic                     ant1_rst_n,
    input  logic [              3:0] ant1_i,
    input  logic [              3:0] ant1_q,
    output logic [       GAIN_W-1:0] ant1_gain,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [     AXI_ID_W-1:0] m_axi_awid,
    output logic [   AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic [              3:0] m_axi_awcache,
    output logic [              2:0] m_axi_awprot,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    output logic [   AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    input  logic [     AXI_ID_W-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     irq
);

  raw_sample_t [1:0]             ant_sample;
  logic        [1:0][GAIN_W-1:0] ant_gain;

  // Pack antenna samples
  assign ant_sample[0] = {ant0_i, ant0_q};
  assign ant_sample[1] = {ant1_i, ant1_q};
  assign ant0_gain = ant_gain[0];
  assign ant1_gain = ant_gain[1];

  kg_b1c_core u_core (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .ant_clk       ({ant1_clk, ant0_clk}),
      .ant_rst_n     ({ant1_rst_n, ant0_rst_n}),
      .ant_sample    (ant_sample),
      .ant_gain      (ant_gain),
      .time_mark_in  (1'b0),
      // The survey build has no 1PPS output
      /* verilator lint_off PINCONNECTEMPTY */
      .pps_out       (),
      /* verilator lint_on PINCONNECTEMPTY */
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
      .m_axi_bresp   (m_axi_bresp),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

endmodule
