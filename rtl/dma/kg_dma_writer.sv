// DMA AXI4 write master

module kg_dma_writer
  import kg_pkg::*;
  import kg_csr_pkg::*;
#(
    parameter int MAX_OUTSTANDING = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic   [   NUM_RINGS-1:0]                   head_ready,
    input  logic   [   NUM_RINGS-1:0][  AXI_ADDR_W-1:0] head_addr,
    output logic   [   NUM_RINGS-1:0]                   head_take,
    input  entry_t [   NUM_RINGS-1:0]                   take_entry,
    input  logic   [   NUM_RINGS-1:0]                   wb_request,
    input  logic   [   NUM_RINGS-1:0][  AXI_ADDR_W-1:0] wb_addr,
    input  logic   [   NUM_RINGS-1:0][RING_INDEX_W-1:0] wb_index,
    output logic   [   NUM_RINGS-1:0]                   wb_take,
    output logic   [   NUM_RINGS-1:0]                   resp_valid,
    output logic                                        resp_writeback,
    output logic   [             1:0]                   resp_code,
    output logic                                        m_axi_awvalid,
    input  logic                                        m_axi_awready,
    output logic   [    AXI_ID_W-1:0]                   m_axi_awid,
    output logic   [  AXI_ADDR_W-1:0]                   m_axi_awaddr,
    output logic   [             7:0]                   m_axi_awlen,
    output logic   [             2:0]                   m_axi_awsize,
    output logic   [             1:0]                   m_axi_awburst,
    output logic   [             3:0]                   m_axi_awcache,
    output logic   [             2:0]                   m_axi_awprot,
    output logic                                        m_axi_wvalid,
    input  logic                                        m_axi_wready,
    output logic   [  AXI_DATA_W-1:0]                   m_axi_wdata,
    output logic   [AXI_DATA_W/8-1:0]                   m_axi_wstrb,
    output logic                                        m_axi_wlast,
    input  logic                                        m_axi_bvalid,
    output logic                                        m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only ID 0 is ever issued, so the response ID carries nothing
    input  logic   [    AXI_ID_W-1:0]                   m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [             1:0]                   m_axi_bresp
);

  localparam int BEATS_PER_ENTRY = ENTRY_W / AXI_DATA_W;
  localparam int BEAT_W = $clog2(BEATS_PER_ENTRY);
  localparam int STRB_W = AXI_DATA_W / 8;
  localparam int RING_W = $clog2(NUM_RINGS);
  localparam int TAG_W = RING_W + 1;
  localparam int TRACK_LEVEL_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int WORD_SEL_LSB = 2;
  localparam logic [3:0] AWCACHE_VALUE = 4'b0011;
  localparam logic [2:0] AWPROT_VALUE = 3'b000;
  localparam logic [2:0] AWSIZE_VALUE = 3'($clog2(STRB_W));

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic              writeback;
  } write_tag_t;

  localparam int SLOTS = 2;

  logic aw_pending;
  logic response_ready;
  logic can_issue;
  logic issue;
  logic pick_writeback;
  logic pick_entry;
  logic [RING_W-1:0] pick_ring;
  logic record_last;
  logic [AXI_ADDR_W-1:0] picked_head_addr;
  logic [AXI_ADDR_W-1:WORD_SEL_LSB] picked_wb_addr;
  logic [RING_INDEX_W-1:0] picked_wb_index;
  entry_t loaded_entry;
  logic both_records;

  // Write data slots, filled in issue order and drained by the W channel
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_loaded;
  entry_t [SLOTS-1:0] slot_data;
  logic [SLOTS-1:0][STRB_W-1:0] slot_strb;
  logic [SLOTS-1:0][BEAT_W-1:0] slot_last_beat;
  logic fill_slot;
  logic drain_slot;
  logic loading;
  logic load_slot;
  logic [RING_W-1:0] load_ring;
  logic [BEAT_W-1:0] beat;
  logic w_done;

  write_tag_t issue_tag;
  write_tag_t resp_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue gate on track_level already keeps the tag FIFO from overflowing
  logic track_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic track_valid;
  logic [TRACK_LEVEL_W-1:0] track_level;
  logic resp_fire;

  // Choose the next write
  assign can_issue = !aw_pending && !slot_valid[fill_slot] && response_ready &&
      (track_level < TRACK_LEVEL_W'(MAX_OUTSTANDING));
  assign both_records = head_ready[RING_MEAS] && head_ready[RING_TRACK];
  assign issue = can_issue && (pick_entry || pick_writeback);

  always_comb begin
    pick_writeback = 1'b0;
    pick_entry = 1'b0;
    pick_ring = '0;
    if (wb_request != '0) begin
      pick_writeback = 1'b1;
      for (int ring = NUM_RINGS - 1; ring >= 0; ring--) begin
        if (wb_request[ring]) pick_ring = RING_W'(ring);
      end
    end else if (both_records) begin
      pick_entry = 1'b1;
      pick_ring  = record_last ? RING_W'(RING_MEAS) : RING_W'(RING_TRACK);
    end else if (head_ready[RING_MEAS]) begin
      pick_entry = 1'b1;
      pick_ring  = RING_W'(RING_MEAS);
    end else if (head_ready[RING_TRACK]) begin
      pick_entry = 1'b1;
      pick_ring  = RING_W'(RING_TRACK);
    end else if (head_ready[RING_RAW]) begin
      pick_entry = 1'b1;
      pick_ring  = RING_W'(RING_RAW);
    end
  end

  // Decode the ring by comparison, because the ring number has unused codes
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      head_take[ring] = can_issue && pick_entry && (pick_ring == RING_W'(ring));
      wb_take[ring]   = can_issue && pick_writeback && (pick_ring == RING_W'(ring));
    end
  end

  // Select the chosen ring's fields with a default, because the ring number has unused codes
  always_comb begin
    picked_head_addr = '0;
    picked_wb_addr = '0;
    picked_wb_index = '0;
    loaded_entry = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (pick_ring == RING_W'(ring)) begin
        picked_head_addr = head_addr[ring];
        picked_wb_addr   = wb_addr[ring][AXI_ADDR_W-1:WORD_SEL_LSB];
        picked_wb_index  = wb_index[ring];
      end
      if (load_ring == RING_W'(ring)) loaded_entry = take_entry[ring];
    end
  end

  // Remember the record ring served last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_last <= 1'b1;
    end else if (can_issue && pick_entry && pick_ring != RING_W'(RING_RAW)) begin
      record_last <= (pick_ring == RING_W'(RING_TRACK));
    end
  end

  // Drive the address channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending   <= 1'b0;
      m_axi_awaddr <= '0;
      m_axi_awlen  <= '0;
    end else if (issue) begin
      aw_pending <= 1'b1;
      if (pick_writeback) begin
        m_axi_awaddr <= {picked_wb_addr[AXI_ADDR_W-1:$clog2(STRB_W)], $clog2(STRB_W)'(0)};
        m_axi_awlen  <= '0;
      end else begin
        m_axi_awaddr <= picked_head_addr;
        m_axi_awlen  <= 8'(BEATS_PER_ENTRY - 1);
      end
    end else if (m_axi_awready) begin
      aw_pending <= 1'b0;
    end
  end

  // Fill and drain the data slots
  assign w_done = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_loaded <= '0;
      fill_slot <= 1'b0;
      drain_slot <= 1'b0;
      loading <= 1'b0;
      load_slot <= 1'b0;
      load_ring <= '0;
      beat <= '0;
    end else begin
      loading <= issue && pick_entry;
      if (loading) slot_loaded[load_slot] <= 1'b1;

      if (issue) begin
        slot_valid[fill_slot] <= 1'b1;
        slot_loaded[fill_slot] <= pick_writeback;
        fill_slot <= !fill_slot;
        load_slot <= fill_slot;
        load_ring <= pick_ring;
      end

      if (m_axi_wvalid && m_axi_wready) beat <= w_done ? '0 : beat + 1'b1;
      if (w_done) begin
        slot_valid[drain_slot] <= 1'b0;
        drain_slot <= !drain_slot;
      end
    end
  end

  // Capture the payloads
  always_ff @(posedge clk) begin
    if (issue && pick_writeback) begin
      slot_data[fill_slot] <= ENTRY_W'({(AXI_DATA_W / 32) {32'(picked_wb_index)}});
    end
    if (loading) begin
      slot_data[load_slot] <= loaded_entry;
    end
    if (issue) begin
      if (pick_writeback)
        slot_strb[fill_slot] <= STRB_W'(4'hF) << (4 * picked_wb_addr[WORD_SEL_LSB+:2]);
      else slot_strb[fill_slot] <= '1;
    end
  end

  // Reset the last beats, which drive wlast before the first write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_last_beat <= '0;
    end else if (issue) begin
      slot_last_beat[fill_slot] <= pick_writeback ? '0 : BEAT_W'(BEATS_PER_ENTRY - 1);
    end
  end

  // Gate the handshakes with the reset itself so that nothing is offered in its first cycle
  assign m_axi_awvalid = aw_pending && rst_n;
  assign m_axi_wvalid = slot_valid[drain_slot] && slot_loaded[drain_slot] && rst_n;
  assign m_axi_bready = response_ready && rst_n;
  assign m_axi_wdata = slot_data[drain_slot][beat*AXI_DATA_W+:AXI_DATA_W];
  assign m_axi_wstrb = slot_strb[drain_slot];
  assign m_axi_wlast = (beat == slot_last_beat[drain_slot]);

  assign m_axi_awid = '0;
  assign m_axi_awsize = AWSIZE_VALUE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AWCACHE_VALUE;
  assign m_axi_awprot = AWPROT_VALUE;

  // Keep responses away while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) response_ready <= 1'b0;
    else response_ready <= 1'b1;
  end

  // Remember the owner of each write
  assign issue_tag.ring = pick_ring;
  assign issue_tag.writeback = pick_writeback;
  assign resp_fire = m_axi_bvalid && m_axi_bready;

  kg_sync_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(track_ready),
      .push_data (issue_tag),
      .pop_valid (track_valid),
      .pop_ready (resp_fire),
      .pop_data  (resp_tag),
      .level     (track_level)
  );

  // Hand each response to its ring
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      resp_valid[ring] = resp_fire && track_valid && (resp_tag.ring == RING_W'(ring));
    end
  end
  assign resp_writeback = resp_tag.writeback;
  assign resp_code = m_axi_bresp;

endmodule
