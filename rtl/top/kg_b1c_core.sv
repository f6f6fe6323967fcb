// B1C baseband core

module kg_b1c_core
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [ NUM_ANTENNAS-1:0]             ant_clk,
    input  logic        [ NUM_ANTENNAS-1:0]             ant_rst_n,
    input  raw_sample_t [ NUM_ANTENNAS-1:0]             ant_sample,
    output logic        [ NUM_ANTENNAS-1:0][GAIN_W-1:0] ant_gain,
    input  logic                                        time_mark_in,
    output logic                                        pps_out,
    output logic                                        m_axi_awvalid,
    input  logic                                        m_axi_awready,
    output logic        [     AXI_ID_W-1:0]             m_axi_awid,
    output logic        [   AXI_ADDR_W-1:0]             m_axi_awaddr,
    output logic        [              7:0]             m_axi_awlen,
    output logic        [              2:0]             m_axi_awsize,
    output logic        [              1:0]             m_axi_awburst,
    output logic        [              3:0]             m_axi_awcache,
    output logic        [              2:0]             m_axi_awprot,
    output logic                                        m_axi_wvalid,
    input  logic                                        m_axi_wready,
    output logic        [   AXI_DATA_W-1:0]             m_axi_wdata,
    output logic        [ AXI_DATA_W/8-1:0]             m_axi_wstrb,
    output logic                                        m_axi_wlast,
    input  logic                                        m_axi_bvalid,
    output logic                                        m_axi_bready,
    input  logic        [     AXI_ID_W-1:0]             m_axi_bid,
    input  logic        [              1:0]             m_axi_bresp,
    input  logic                                        s_axil_awvalid,
    output logic                                        s_axil_awready,
    input  logic        [  AXIL_ADDR_W-1:0]             s_axil_awaddr,
    input  logic        [              2:0]             s_axil_awprot,
    input  logic                                        s_axil_wvalid,
    output logic                                        s_axil_wready,
    input  logic        [  AXIL_DATA_W-1:0]             s_axil_wdata,
    input  logic        [AXIL_DATA_W/8-1:0]             s_axil_wstrb,
    output logic                                        s_axil_bvalid,
    input  logic                                        s_axil_bready,
    output logic        [              1:0]             s_axil_bresp,
    input  logic                                        s_axil_arvalid,
    output logic                                        s_axil_arready,
    input  logic        [  AXIL_ADDR_W-1:0]             s_axil_araddr,
    input  logic        [              2:0]             s_axil_arprot,
    output logic                                        s_axil_rvalid,
    input  logic                                        s_axil_rready,
    output logic        [  AXIL_DATA_W-1:0]             s_axil_rdata,
    output logic        [              1:0]             s_axil_rresp,
    output logic                                        irq
);

  // Unit interfaces
  kg_slot_if slot ();
  kg_raw_if raw ();
  kg_decim_if decim ();
  kg_code_rd_if #(.NUM_CLIENTS(NUM_LANES)) code_rd ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) acq_code_rd ();
  kg_sec_rd_if sec_rd ();
  kg_update_if #(.T(lane_cmd_t)) cmd_update ();
  kg_update_if #(.T(loop_update_t)) loop_update ();
  kg_stream_if #(.T(dump_event_t)) dump_events ();
  kg_dump_rd_if dump_rd ();
  kg_capture_if capture ();
  kg_stream_if #(.T(host_cmd_t)) host_cmds ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_stream_if #(.T(loss_event_t)) loss_events ();
  kg_stream_if #(.T(sync_req_t)) sync_reqs ();
  kg_stream_if #(.T(sync_result_t)) sync_results ();
  kg_stream_if #(.T(acq_job_t)) host_jobs ();
  kg_stream_if #(.T(acq_job_t)) acq_jobs ();
  kg_stream_if #(.T(acq_result_t)) acq_results ();
  kg_stream_if #(.T(entry_t)) track_records ();
  kg_stream_if #(.T(entry_t)) meas_records ();
  kg_notch_if notch ();
  kg_csr_if csr ();

  // Interrupt events
  logic                 sample_error_event;
  logic                 realign_event;
  logic                 late_update_event;
  logic                 loss_event_pulse;
  logic                 cmd_error_event;
  logic                 epoch_event;
  logic [NUM_RINGS-1:0] ring_event;
  logic                 dma_error_event;
  logic                 drop_event;
  logic                 time_mark_event;
  logic                 pps_event;
  logic                 acq_done_event;
  logic                 job_refused_event;
  logic                 sync_event;
  logic                 mgr_event;
  logic                 notch_event;
  acq_hint_t            acq_hint;
  acq_banks_t           acq_banks;
  logic                 codegen_ready_q;

  // Sample front end
  kg_sample_front u_front (
      .clk               (clk),
      .rst_n             (rst_n),
      .ant_clk           (ant_clk),
      .ant_rst_n         (ant_rst_n),
      .ant_sample        (ant_sample),
      .ant_gain          (ant_gain),
      .slot              (slot.source),
      .raw               (raw.source),
      .decim             (decim.source),
      .fe_cfg            (csr.fe_cfg),
      .fe_status         (csr.fe_status),
      .notch_cfg         (csr.notch_cfg),
      .notch_status      (csr.notch_status),
      .notch             (notch.source),
      .time_status       (csr.time_status),
      .sample_error_event(sample_error_event),
      .realign_event     (realign_event)
  );

  // Legendre stores
  kg_codegen #(
      .NUM_CLIENTS(NUM_LANES)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(code_rd.server),
      .acq_rd (acq_code_rd.server),
      .sec_rd (sec_rd.server),
      .ready  (csr.codegen_ready)
  );

  // Correlator lanes
  kg_lane_array u_lanes (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot             (slot.sink),
      .code_rd          (code_rd.client),
      .cmd_update       (cmd_update.sink),
      .loop_update      (loop_update.sink),
      .dump_events      (dump_events.source),
      .dump_rd          (dump_rd.lanes),
      .capture          (capture.lanes),
      .lane_status      (csr.lane_status),
      .late_update_event(late_update_event)
  );

  // Tracking loops
  kg_loop_engine u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot            (slot.sink),
      .dump_events     (dump_events.sink),
      .dump_rd         (dump_rd.reader),
      .loop_cmds       (loop_cmds.sink),
      .loop_update     (loop_update.source),
      .track_records   (track_records.source),
      .loss_events     (loss_events.source),
      .sync_reqs       (sync_reqs.source),
      .sync_results    (sync_results.sink),
      .cfg             (csr.loop_cfg),
      .pullin_cfg      (csr.loop_cfg.pullin),
      .status          (csr.loop_status),
      .loss_event_pulse(loss_event_pulse),
      .sync_event      (sync_event)
  );

  // Secondary-code synchronizer
  kg_sec_sync u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .requests(sync_reqs.sink),
      .results (sync_results.source),
      .sec_rd  (sec_rd.client),
      .cfg     (csr.loop_cfg)
  );

  // Acquisition engine
  kg_acq_engine u_acq (
      .clk       (clk),
      .rst_n     (rst_n),
      .decim     (decim.sink),
      .code_rd   (acq_code_rd.client),
      .jobs      (acq_jobs.sink),
      .hint      (acq_hint),
      .results   (acq_results.source),
      .cfg       (csr.acq_cfg),
      .status    (csr.acq_status),
      .done_event(acq_done_event),
      .banks     (acq_banks)
  );

  // Channel manager
  kg_chan_mgr u_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot             (slot.sink),
      .host_cmds        (host_cmds.sink),
      .host_jobs        (host_jobs.sink),
      .lane_cmd         (cmd_update.source),
      .loop_cmds        (loop_cmds.source),
      .loss_events      (loss_events.sink),
      .acq_jobs         (acq_jobs.source),
      .acq_hint         (acq_hint),
      .acq_banks        (acq_banks),
      .acq_results      (acq_results.sink),
      .notch            (notch.sink),
      .handoff_cfg      (csr.handoff_cfg),
      .reacq_cfg        (csr.reacq_cfg),
      .event_pop        (csr.event_pop),
      .status           (csr.mgr_status),
      .cmd_error_event  (cmd_error_event),
      .job_refused_event(job_refused_event),
      .mgr_event        (mgr_event),
      .notch_event      (notch_event)
  );

  // Measurement latch
  kg_meas_latch u_meas (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot.sink),
      .capture    (capture.latch),
      .records    (meas_records.source),
      .cfg        (csr.meas_cfg),
      .status     (csr.meas_status),
      .epoch_event(epoch_event)
  );

  // Host memory writes
  kg_dma u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot           (slot.sink),
      .meas_records   (meas_records.sink),
      .track_records  (track_records.sink),
      .raw            (raw.sink),
      .decim          (decim.sink),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .ring_cfg       (csr.ring_cfg),
      .ring_status    (csr.ring_status),
      .raw_cfg        (csr.raw_cfg),
      .raw_status     (csr.raw_status),
      .ring_event     (ring_event),
      .dma_error_event(dma_error_event),
      .drop_event     (drop_event)
  );

  // 1PPS and time mark
  if (HAS_TIMING_PORTS) begin : g_timing
    kg_timing u_timing (
        .clk             (clk),
        .rst_n           (rst_n),
        .slot            (slot.sink),
        .time_mark_in    (time_mark_in),
        .pps_out         (pps_out),
        .pps_cfg         (csr.pps_cfg),
        .pps_status      (csr.pps_status),
        .time_mark_status(csr.time_mark_status),
        .time_mark_event (time_mark_event),
        .pps_event       (pps_event)
    );
  end else begin : g_no_timing
    // The build has no timing ports, so their inputs are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_timing_inputs;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_timing_inputs = ^{time_mark_in, csr.pps_cfg};
    assign pps_out              = 1'b0;
    assign csr.time_mark_status = '0;
    assign csr.pps_status       = '0;
    assign time_mark_event      = 1'b0;
    assign pps_event            = 1'b0;
  end

  // Flag code generator ready once
  always_ff @(posedge clk) begin
    if (!rst_n) codegen_ready_q <= 1'b0;
    else codegen_ready_q <= csr.codegen_ready;
  end

  // Collect interrupt events
  always_comb begin
    csr.irq_event                    = '0;
    csr.irq_event[IRQ_SAMPLE_ERROR]  = sample_error_event;
    csr.irq_event[IRQ_REALIGN]       = realign_event;
    csr.irq_event[IRQ_CODEGEN_READY] = csr.codegen_ready && !codegen_ready_q;
    csr.irq_event[IRQ_LATE_UPDATE]   = late_update_event;
    csr.irq_event[IRQ_MEAS_EPOCH]    = epoch_event;
    csr.irq_event[IRQ_RING_MEAS]     = ring_event[RING_MEAS];
    csr.irq_event[IRQ_RING_TRACK]    = ring_event[RING_TRACK];
    csr.irq_event[IRQ_RING_RAW]      = ring_event[RING_RAW];
    csr.irq_event[IRQ_DMA_ERROR]     = dma_error_event;
    csr.irq_event[IRQ_DROP]          = drop_event;
    csr.irq_event[IRQ_LOSS_OF_LOCK]  = loss_event_pulse;
    csr.irq_event[IRQ_CMD_ERROR]     = cmd_error_event;
    csr.irq_event[IRQ_TIME_MARK]     = time_mark_event;
    csr.irq_event[IRQ_ACQ_DONE]      = acq_done_event;
    csr.irq_event[IRQ_JOB_REFUSED]   = job_refused_event;
    csr.irq_event[IRQ_SEC_SYNC]      = sync_event;
    csr.irq_event[IRQ_MGR_EVENT]     = mgr_event;
    csr.irq_event[IRQ_PPS]           = pps_event;
    csr.irq_event[IRQ_NOTCH]         = notch_event;
  end

  // Register file
  kg_regfile u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .csr           (csr.regfile),
      .host_cmds     (host_cmds.source),
      .host_jobs     (host_jobs.source),
      .irq           (irq)
  );

endmodule
