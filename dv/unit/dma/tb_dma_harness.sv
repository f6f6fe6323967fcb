// DMA test harness with host and sample models

// Testbench models keep state in blocking assignments, mix widths in checks and use part of wide records
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */

module tb_dma_harness
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  kg_slot_if slot_bus ();
  kg_stream_if #(.T(entry_t)) meas_stream ();
  kg_stream_if #(.T(entry_t)) track_stream ();
  kg_raw_if raw_bus ();
  kg_decim_if decim_bus ();

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  ring_cfg_t [NUM_RINGS-1:0] ring_cfg;
  ring_status_t [NUM_RINGS-1:0] ring_status;
  raw_cfg_t raw_cfg;
  raw_status_t raw_status;
  logic [NUM_RINGS-1:0] ring_event;
  logic dma_error_event;
  logic drop_event;

  kg_dma dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot           (slot_bus),
      .meas_records   (meas_stream),
      .track_records  (track_stream),
      .raw            (raw_bus),
      .decim          (decim_bus),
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
      .ring_cfg       (ring_cfg),
      .ring_status    (ring_status),
      .raw_cfg        (raw_cfg),
      .raw_status     (raw_status),
      .ring_event     (ring_event),
      .dma_error_event(dma_error_event),
      .drop_event     (drop_event)
  );

  tb_dma_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Turn a seed name into a seed
  function automatic int unsigned seed_of(string name);
    int unsigned hash = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ int'(name[i])) * 32'h0100_0193;
    return hash;
  endfunction

  // Entries offered per ring since its start
  entry_t offered[NUM_RINGS][$];
  int host_enable[NUM_RINGS];
  int host_delay[NUM_RINGS];
  int host_check_content[NUM_RINGS];
  longint last_seq[NUM_RINGS];
  int consumed[NUM_RINGS];
  int gaps[NUM_RINGS];
  int event_count[NUM_RINGS];
  int error_events = 0;
  int drop_events = 0;

  function automatic longint entry_addr(int ring, int index);
    return longint'({ring_cfg[ring].base[AXI_ADDR_W-1:6], 6'd0}) + 64 * index;
  endfunction

  function automatic entry_t random_entry(logic [7:0] kind);
    entry_t entry;
    for (int w = 0; w < ENTRY_WORDS; w++) entry[w*32+:32] = $urandom();
    entry[7:0] = kind;
    return entry;
  endfunction

  // Record driver, one entry per ring and cycle
  entry_t send_queue[2][$];

  always @(posedge clk) begin
    entry_t meas_next;
    entry_t track_next;
    logic   meas_send;
    logic   track_send;
    meas_send  = send_queue[RING_MEAS].size() != 0;
    track_send = send_queue[RING_TRACK].size() != 0;
    meas_next  = meas_send ? send_queue[RING_MEAS].pop_front() : '0;
    track_next = track_send ? send_queue[RING_TRACK].pop_front() : '0;
    meas_stream.valid  <= meas_send;
    meas_stream.data   <= meas_next;
    track_stream.valid <= track_send;
    track_stream.data  <= track_next;
  end

  task automatic offer(int ring, entry_t entry);
    offered[ring].push_back(entry);
    send_queue[ring].push_back(entry);
    while (send_queue[ring].size() != 0) @(posedge clk);
  endtask

  task automatic offer_both(entry_t meas_entry, entry_t track_entry);
    offered[RING_MEAS].push_back(meas_entry);
    offered[RING_TRACK].push_back(track_entry);
    send_queue[RING_MEAS].push_back(meas_entry);
    send_queue[RING_TRACK].push_back(track_entry);
    while (send_queue[RING_MEAS].size() != 0 || send_queue[RING_TRACK].size() != 0) @(posedge clk);
  endtask

  task automatic setup_ring(int ring, longint base, int size, bit writeback, longint writeback_addr);
    ring_cfg[ring].base <= AXI_ADDR_W'(base);
    ring_cfg[ring].size <= RING_INDEX_W'(size);
    ring_cfg[ring].read_index <= '0;
    ring_cfg[ring].writeback_enable <= writeback;
    ring_cfg[ring].writeback_addr <= AXI_ADDR_W'(writeback_addr);
    offered[ring].delete();
    last_seq[ring] = -1;
    consumed[ring] = 0;
    gaps[ring] = 0;
    @(posedge clk);
  endtask

  task automatic enable_ring(int ring, bit on);
    ring_cfg[ring].enable <= on;
    repeat (3) @(posedge clk);
  endtask

  task automatic reset_for(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Wait until every offered entry of the ring is consumed or counted as dropped
  task automatic drain(int ring, int limit);
    int waited = 0;
    while (waited < limit && int'(consumed[ring] + ring_status[ring].drop_count) < offered[ring].size()) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf(
          "ring %0d did not drain: %0d consumed, %0d dropped, %0d offered",
          ring,
          consumed[ring],
          ring_status[ring].drop_count,
          offered[ring].size()
          ));
  endtask

  // Consume each ring like the host, checking content and sequence
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_host
    always @(posedge clk) begin
      if (rst_n && host_enable[r] != 0 && ring_cfg[r].enable &&
          ring_status[r].write_index != ring_cfg[r].read_index) begin
        entry_t got;
        entry_t want;
        longint seq;
        int index;
        repeat (host_delay[r]) @(posedge clk);
        index = int'(ring_cfg[r].read_index);
        got   = mem.read_entry(entry_addr(r, index));
        seq   = longint'(got[63:32]);
        check(seq > last_seq[r], $sformatf("ring %0d index %0d seq %0d after %0d", r, index, seq, last_seq[r]));
        if (host_check_content[r] == 0) begin
          checks++;
        end else if (seq < offered[r].size()) begin
          want = offered[r][seq];
          want[63:32] = 32'(seq);
          check(got == want, $sformatf(
                "ring %0d index %0d seq %0d content\n got  %h\n want %h", r, index, seq, got, want));
        end else begin
          fail($sformatf("ring %0d seq %0d was never offered", r, seq));
        end
        gaps[r] += int'(seq - last_seq[r] - 1);
        last_seq[r] = seq;
        consumed[r]++;
        ring_cfg[r].read_index <= (ring_cfg[r].read_index + 1'b1 == ring_cfg[r].size) ? '0 :
            ring_cfg[r].read_index + 1'b1;
        @(posedge clk);
      end
    end

    // Write index moves only after the OKAY of its entry
    logic [RING_INDEX_W-1:0] seen_index;
    logic [RING_INDEX_W-1:0] seen_writeback;
    always @(posedge clk) begin
      if (!rst_n) begin
        seen_index <= '0;
      end else begin
        if (ring_status[r].write_index != seen_index) begin
          longint addr;
          int prev;
          prev = (ring_status[r].write_index == 0) ? int'(ring_cfg[r].size) - 1 : int'(ring_status[r].write_index) - 1;
          addr = entry_addr(r, prev);
          if (ring_status[r].write_index != '0 || seen_index + 1'b1 == ring_cfg[r].size) begin
            check(mem.okay_cycle.exists(addr) && mem.issue_cycle.exists(addr
                  ) && mem.okay_cycle[addr] >= mem.issue_cycle[addr] && mem.okay_cycle[addr] <= mem.cycle, $sformatf(
                  "ring %0d index %0d advanced before OKAY of entry %0d", r, ring_status[r].write_index, prev));
            check(ring_event[r], $sformatf("ring %0d advanced without ring_event", r));
          end
          seen_index <= ring_status[r].write_index;
        end else begin
          check(!ring_event[r], $sformatf("ring %0d ring_event without advance", r));
        end
        if (ring_event[r]) event_count[r]++;
      end
    end

    // Write-back lands only after the OKAY of the entry before it
    always @(posedge clk) begin
      if (rst_n && ring_cfg[r].writeback_enable) begin
        logic [31:0] value;
        value = mem.read_word(longint'({ring_cfg[r].writeback_addr[AXI_ADDR_W-1:2], 2'b00}));
        if (value[RING_INDEX_W-1:0] != seen_writeback) begin
          longint addr;
          int prev;
          prev = (value == 0) ? int'(ring_cfg[r].size) - 1 : int'(value) - 1;
          addr = entry_addr(r, prev);
          check(value[31:RING_INDEX_W] == '0, "write-back upper bits");
          check(mem.okay_cycle.exists(addr) && mem.okay_cycle[addr] >= mem.issue_cycle[addr], $sformatf(
                "ring %0d write-back %0d before OKAY of entry %0d", r, value, prev));
          seen_writeback <= value[RING_INDEX_W-1:0];
        end
      end else begin
        seen_writeback <= '0;
      end
    end
  end

  // Producers never see backpressure
  always @(posedge clk) begin
    if (rst_n) begin
      check(meas_stream.ready && track_stream.ready, "record ready low");
      if (dma_error_event) error_events++;
      if (drop_event) drop_events++;
    end else if (cycle > 2) begin
      check(!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready, "transfer offered in reset");
    end
  end

  // Every write goes to a ring or to a write-back address in use
  bit legal_writeback[longint];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_cfg[r].writeback_enable)
          legal_writeback[longint'({ring_cfg[r].writeback_addr[AXI_ADDR_W-1:4], 4'h0})] = 1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        bit legal;
        legal = legal_writeback.exists(longint'(m_axi_awaddr)) && m_axi_awlen == 0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (longint'(m_axi_awaddr) >= entry_addr(
                  r, 0
              ) && longint'(m_axi_awaddr) < entry_addr(
                  r, int'(ring_cfg[r].size)
              ))
            legal = 1;
        end
        check(legal, $sformatf("write to %h is outside every ring", m_axi_awaddr));
      end
    end
  end

  // Full strobes on every entry beat
  always @(posedge clk) begin
    if (rst_n && m_axi_wvalid && m_axi_wready && m_axi_wstrb != '1) begin
      check(m_axi_wlast && $countones(m_axi_wstrb) == 4, $sformatf("partial strobe %h", m_axi_wstrb));
    end
  end

  // Sample sources, one raw sample per slot
  sample_n_t sample_now;
  int slot_phase = 0;
  int decim_phase = 0;
  raw_sample_t raw_history[longint][NUM_ANTENNAS];
  logic [3:0] decim_history[longint][NUM_ANTENNAS];
  bit samples_on = 1'b0;

  always @(posedge clk) begin
    logic raw_valid;
    logic decim_valid;
    raw_valid   = 1'b0;
    decim_valid = 1'b0;
    if (!rst_n) begin
      slot_phase = 0;
    end else if (samples_on) begin
      if (slot_phase == 0) begin
        raw_sample_t   [NUM_ANTENNAS-1:0] raw_now;
        decim_sample_t [NUM_ANTENNAS-1:0] decim_now;
        sample_now = sample_now + 1'b1;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          raw_now[a] = raw_sample_t'($urandom());
          decim_now[a] = decim_sample_t'($urandom());
          raw_history[longint'(sample_now)][a] = raw_now[a];
        end
        raw_valid = 1'b1;
        slot_bus.sample_n <= sample_now;
        raw_bus.sample <= raw_now;
        raw_bus.sample_n <= sample_now;
        decim_phase = (decim_phase + 1) % DECIMATION;
        if (decim_phase == 0) begin
          for (int a = 0; a < NUM_ANTENNAS; a++) begin
            decim_history[longint'(sample_now)][a] = {decim_now[a].i, decim_now[a].q};
          end
          decim_valid = 1'b1;
          decim_bus.sample   <= decim_now;
          decim_bus.sample_n <= sample_now;
        end
      end
      slot_phase = (slot_phase + 1) % CYCLES_PER_SAMPLE;
    end
    slot_bus.slot_start <= raw_valid;
    raw_bus.valid <= raw_valid;
    decim_bus.valid <= decim_valid;
  end

  initial begin
    meas_stream.valid = 1'b0;
    track_stream.valid = 1'b0;
    meas_stream.data = '0;
    track_stream.data = '0;
    slot_bus.slot_start = 1'b0;
    slot_bus.sample_n = '0;
    slot_bus.sample = '0;
    slot_bus.notch_flag = '0;
    slot_bus.cycle = '0;
    raw_bus.valid = 1'b0;
    raw_bus.sample = '0;
    raw_bus.sample_n = '0;
    decim_bus.valid = 1'b0;
    decim_bus.sample = '0;
    decim_bus.sample_n = '0;
    ring_cfg = '0;
    raw_cfg = '0;
    sample_now = 48'h0000_7FFF_FF00;
    for (int r = 0; r < NUM_RINGS; r++) begin
      host_enable[r] = 0;
      host_delay[r] = 0;
      host_check_content[r] = 1;
      last_seq[r] = -1;
      consumed[r] = 0;
      gaps[r] = 0;
      event_count[r] = 0;
    end
  end

endmodule
