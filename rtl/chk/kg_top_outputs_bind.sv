// Survey top output checker bind

bind kg_b1c_survey kg_top_outputs_chk #(
    .WIDTH(10 + 2 * kg_pkg::GAIN_W)
) u_outputs_chk (
    .clk(clk_core),
    .rst_n(rst_core_n),
    .controls({
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_wlast,
      m_axi_bready,
      s_axil_awready,
      s_axil_wready,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rvalid,
      irq,
      ant0_gain,
      ant1_gain
    })
);
