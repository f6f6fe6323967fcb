// Ring traffic, drops, arbitration and error halts

if (1) begin : dma_rings
  bit selected = kg_tb_test_pkg::picked("dma_rings");

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint MEAS_BASE = 64'h10_0000_0F00;
  localparam longint TRACK_BASE = 64'h10_0010_0000;
  localparam longint RAW_BASE = 64'h10_0020_0000;
  localparam longint MEAS_WRITEBACK = 64'h20_0000_0004;
  localparam longint TRACK_WRITEBACK = 64'h20_0000_0018;
  localparam int MEAS_SIZE = 40;
  localparam int TRACK_SIZE = 24;
  localparam int RAW_SIZE = 16;

  string seed_name;
  int unsigned seed;

  // Stop a hung run
  initial if (selected) begin
    repeat (WATCHDOG_CYCLES) @(posedge h.clk);
    $fatal(1, "dma_rings: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic int ring_of(longint addr);
    if (addr >= MEAS_BASE && addr < MEAS_BASE + 64 * MEAS_SIZE) return RING_MEAS;
    if (addr >= TRACK_BASE && addr < TRACK_BASE + 64 * TRACK_SIZE) return RING_TRACK;
    if (addr >= RAW_BASE && addr < RAW_BASE + 64 * RAW_SIZE) return RING_RAW;
    return -1;
  endfunction

  task automatic setup_all();
    h.setup_ring(RING_MEAS, MEAS_BASE, MEAS_SIZE, 1'b1, MEAS_WRITEBACK);
    h.setup_ring(RING_TRACK, TRACK_BASE + 13, TRACK_SIZE, 1'b1, TRACK_WRITEBACK);
    h.setup_ring(RING_RAW, RAW_BASE, RAW_SIZE, 1'b0, 0);
    for (int r = 0; r < NUM_RINGS; r++) h.enable_ring(r, 1'b1);
  endtask

  // Mixed random traffic on both record rings
  task automatic random_traffic(int count, int gap_max);
    int meas_left = count;
    int track_left = count;
    while (meas_left > 0 || track_left > 0) begin
      bit send_meas;
      bit send_track;
      send_meas  = meas_left > 0 && $urandom_range(1, 0) == 1;
      send_track = track_left > 0 && $urandom_range(1, 0) == 1;
      if (send_meas && send_track) begin
        h.offer_both(h.random_entry(ENTRY_TYPE_MEAS), h.random_entry(ENTRY_TYPE_TRACK));
        meas_left--;
        track_left--;
      end else if (send_meas) begin
        h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
        meas_left--;
      end else if (send_track) begin
        h.offer(RING_TRACK, h.random_entry(ENTRY_TYPE_TRACK));
        track_left--;
      end
      repeat ($urandom_range(gap_max, 0)) @(posedge h.clk);
    end
  endtask

  // Send one more entry so a trailing drop shows as a gap
  task automatic expect_clean(int ring, string phase);
    h.offer(ring, h.random_entry(ring == RING_MEAS ? ENTRY_TYPE_MEAS : ENTRY_TYPE_TRACK));
    h.drain(ring, 20000);
    h.check(h.gaps[ring] == int'(h.ring_status[ring].drop_count), $sformatf(
            "%s: ring %0d gaps %0d, drop_count %0d", phase, ring, h.gaps[ring], h.ring_status[ring].drop_count));
  endtask

  initial if (selected) begin
    int drops_before;
    int event_before;
    int track_drops_before;
    int index_before;
    int log_start;
    int order[$];
    int raw_seen;
    int record_after_raw;
    int alternations;
    longint error_addr;
    int error_index;

    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = h.seed_of(seed_name);
    void'($urandom(seed));
    $display("dma_rings: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    h.reset_for(5);
    setup_all();
    for (int r = 0; r < NUM_RINGS; r++) h.host_enable[r] = 1;
    h.host_check_content[RING_RAW] = 0;

    // Random traffic with random stalls
    $display("dma_rings: random traffic");
    h.host_delay[RING_MEAS]  = 2;
    h.host_delay[RING_TRACK] = 1;
    random_traffic(300, 30);
    h.drain(RING_MEAS, 20000);
    h.drain(RING_TRACK, 20000);
    h.check(h.ring_status[RING_MEAS].drop_count == 0 && h.ring_status[RING_TRACK].drop_count == 0,
            "drops in light traffic");
    h.check(h.consumed[RING_MEAS] == 300 && h.consumed[RING_TRACK] == 300, "not every record written");
    h.check(h.event_count[RING_MEAS] == 300 && h.event_count[RING_TRACK] == 300, $sformatf(
            "ring events %0d %0d", h.event_count[RING_MEAS], h.event_count[RING_TRACK]));

    // Write-backs end on the final index
    repeat (100) @(posedge h.clk);
    h.check(h.mem.read_word(MEAS_WRITEBACK) == 32'(h.ring_status[RING_MEAS].write_index), "meas write-back value");
    h.check(h.mem.read_word(TRACK_WRITEBACK) == 32'(h.ring_status[RING_TRACK].write_index), "track write-back value");

    // Slow responses fill the outstanding window
    $display("dma_rings: slow responses");
    h.mem.b_delay_max  = 120;
    h.mem.aw_stall_pct = 0;
    h.mem.w_stall_pct  = 0;
    for (int k = 0; k < 30; k++) begin
      h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
      repeat (2) @(posedge h.clk);
    end
    h.drain(RING_MEAS, 20000);
    h.check(h.mem.max_outstanding == 8, $sformatf("outstanding reached %0d, want 8", h.mem.max_outstanding));
    h.mem.b_delay_max  = 6;
    h.mem.aw_stall_pct = 30;
    h.mem.w_stall_pct  = 30;

    // An epoch burst under half write backpressure
    $display("dma_rings: epoch burst with 50%% write backpressure");
    h.mem.w_half_mode = 1;
    drops_before = int'(h.ring_status[RING_MEAS].drop_count);
    h.host_delay[RING_MEAS] = 0;
    h.host_delay[RING_TRACK] = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (k % 16 == 0) h.offer_both(h.random_entry(ENTRY_TYPE_MEAS), h.random_entry(ENTRY_TYPE_TRACK));
      else h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
    end
    h.drain(RING_MEAS, 20000);
    h.drain(RING_TRACK, 20000);
    h.check(int'(h.ring_status[RING_MEAS].drop_count) == drops_before, "epoch burst dropped records");
    h.check(drops_before != 0 || !h.ring_status[RING_MEAS].dropped, "dropped set without a drop");
    h.mem.w_half_mode = 0;

    // Ring full with a stalled host
    $display("dma_rings: ring full");
    h.host_enable[RING_MEAS] = 0;
    repeat (20) @(posedge h.clk);
    drops_before = int'(h.ring_status[RING_MEAS].drop_count);
    event_before = h.drop_events;
    for (int k = 0; k < 70; k++) begin
      h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
      repeat (10) @(posedge h.clk);
    end
    repeat (200) @(posedge h.clk);
    h.check(int'(h.ring_status[RING_MEAS].drop_count) - drops_before == 70 - (MEAS_SIZE - 1), $sformatf(
            "ring full drops %0d", int'(h.ring_status[RING_MEAS].drop_count) - drops_before));
    h.check(h.ring_status[RING_MEAS].dropped, "dropped not set");
    h.check(h.drop_events > event_before, "no drop_event");
    h.host_enable[RING_MEAS] = 1;
    expect_clean(RING_MEAS, "ring full");
    h.check(h.gaps[RING_MEAS] - drops_before == 70 - (MEAS_SIZE - 1), "sequence gap size");

    // FIFO full while the bus is held
    $display("dma_rings: FIFO full");
    drops_before   = int'(h.ring_status[RING_MEAS].drop_count);
    h.mem.hold_bus = 1;
    repeat (10) @(posedge h.clk);
    for (int k = 0; k < 100; k++) h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
    repeat (10) @(posedge h.clk);
    h.check(
        int'(h.ring_status[RING_MEAS].drop_count) - drops_before >= 100 - 65 &&
            int'(h.ring_status[RING_MEAS].drop_count) - drops_before <= 100 - 64,
        $sformatf("FIFO full drops %0d", int'(h.ring_status[RING_MEAS].drop_count) - drops_before));
    h.mem.hold_bus = 0;
    h.drain(RING_MEAS, 40000);
    expect_clean(RING_MEAS, "FIFO full");

    // Round-robin, raw blocks last
    $display("dma_rings: arbitration");
    h.samples_on = 1'b1;
    h.raw_cfg.source <= RAW_SOURCE_FIFO;
    h.raw_cfg.antenna <= '0;
    h.raw_cfg.start_sample <= '0;
    h.raw_cfg.continuous <= 1'b0;
    h.raw_cfg.length_blocks <= 3;
    repeat (20) @(posedge h.clk);
    h.mem.hold_bus = 1;
    repeat (20) @(posedge h.clk);
    log_start = h.mem.aw_log.size();
    h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
    repeat (5) @(posedge h.clk);
    h.raw_cfg.arm <= 1'b1;
    wait (h.raw_status.busy);
    wait (!h.raw_status.busy);
    h.raw_cfg.arm <= 1'b0;
    for (int k = 0; k < 6; k++) h.offer_both(h.random_entry(ENTRY_TYPE_MEAS), h.random_entry(ENTRY_TYPE_TRACK));
    repeat (5) @(posedge h.clk);
    h.mem.hold_bus = 0;
    h.drain(RING_MEAS, 20000);
    h.drain(RING_TRACK, 20000);
    repeat (300) @(posedge h.clk);
    for (int k = log_start; k < h.mem.aw_log.size(); k++) begin
      if (ring_of(h.mem.aw_log[k]) >= 0) order.push_back(ring_of(h.mem.aw_log[k]));
    end
    raw_seen = 0;
    record_after_raw = 0;
    alternations = 0;
    for (int k = 0; k < order.size(); k++) begin
      if (order[k] == RING_RAW) raw_seen++;
      else if (raw_seen > 0) record_after_raw++;
      if (k > 0 && order[k] != RING_RAW && order[k-1] != RING_RAW && order[k] != order[k-1]) alternations++;
    end
    $display("dma_rings: order after release %p (log %0d to %0d)", order, log_start, h.mem.aw_log.size());
    h.check(raw_seen == 3, $sformatf("raw blocks written %0d", raw_seen));
    h.check(record_after_raw == 0, "a raw block went ahead of a record");
    h.check(alternations >= 10, $sformatf("record rings alternated %0d times", alternations));
    h.samples_on = 1'b0;

    // SLVERR halts the measurement ring only
    $display("dma_rings: error response");
    error_index = (int'(h.ring_status[RING_MEAS].write_index) + 3) % MEAS_SIZE;
    error_addr = h.entry_addr(RING_MEAS, error_index);
    h.mem.err_lo = error_addr + 16;
    h.mem.err_hi = error_addr + 32;
    h.mem.err_enable = 1;
    drops_before = h.error_events;
    track_drops_before = int'(h.ring_status[RING_TRACK].drop_count);
    for (int k = 0; k < 12; k++) begin
      h.offer_both(h.random_entry(ENTRY_TYPE_MEAS), h.random_entry(ENTRY_TYPE_TRACK));
      repeat ($urandom_range(16, 8)) @(posedge h.clk);
    end
    h.drain(RING_TRACK, 20000);
    repeat (400) @(posedge h.clk);
    h.check(h.ring_status[RING_MEAS].halted, "meas ring not halted");
    h.check(h.ring_status[RING_MEAS].error_resp == AXI_RESP_SLVERR, "error_resp");
    h.check(int'(h.ring_status[RING_MEAS].write_index) == error_index, $sformatf(
            "halted at %0d, error at %0d", h.ring_status[RING_MEAS].write_index, error_index));
    h.check(h.error_events == drops_before + 1, "dma_error_event count");
    h.check(!h.ring_status[RING_TRACK].halted && !h.ring_status[RING_RAW].halted, "other ring halted");
    h.check(int'(h.ring_status[RING_TRACK].drop_count) == track_drops_before, "track ring dropped during meas error");
    drops_before = int'(h.ring_status[RING_MEAS].drop_count);
    for (int k = 0; k < 5; k++) h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
    repeat (50) @(posedge h.clk);
    h.check(int'(h.ring_status[RING_MEAS].drop_count) == drops_before + 5, "halted ring did not drop");
    h.check(int'(h.ring_status[RING_MEAS].write_index) == error_index, "halted index moved");

    // Restart the halted ring
    $display("dma_rings: restart");
    h.mem.err_enable = 0;
    h.host_enable[RING_MEAS] = 0;
    h.enable_ring(RING_MEAS, 1'b0);
    h.check(h.ring_status[RING_MEAS].halted, "status cleared before restart");
    h.setup_ring(RING_MEAS, MEAS_BASE, MEAS_SIZE, 1'b1, MEAS_WRITEBACK);
    h.enable_ring(RING_MEAS, 1'b1);
    h.check(
        !h.ring_status[RING_MEAS].halted && h.ring_status[RING_MEAS].write_index == 0 &&
            h.ring_status[RING_MEAS].drop_count == 0 && !h.ring_status[RING_MEAS].dropped,
        "restart state");
    h.host_enable[RING_MEAS] = 1;
    random_traffic(30, 6);
    h.drain(RING_MEAS, 20000);
    h.drain(RING_TRACK, 20000);
    h.check(h.consumed[RING_MEAS] == 30 && h.gaps[RING_MEAS] == 0, "restart traffic");

    // Restart with writes still in flight
    $display("dma_rings: restart with writes in flight");
    h.mem.b_delay_max = 150;
    for (int k = 0; k < 6; k++) h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
    repeat (40) @(posedge h.clk);
    h.check(h.mem.outstanding > 0, "no write in flight at the restart");
    h.host_enable[RING_MEAS] = 0;
    h.ring_cfg[RING_MEAS].enable <= 1'b0;
    @(posedge h.clk);
    index_before = int'(h.ring_status[RING_MEAS].write_index);
    h.setup_ring(RING_MEAS, MEAS_BASE, MEAS_SIZE, 1'b0, 0);
    h.ring_cfg[RING_MEAS].enable <= 1'b1;
    repeat (5) @(posedge h.clk);
    h.check(h.ring_status[RING_MEAS].write_index != 0 || index_before == 0,
            "ring restarted before its writes were answered");
    h.mem.b_delay_max = 6;
    wait (h.mem.outstanding == 0);
    repeat (5) @(posedge h.clk);
    h.check(h.ring_status[RING_MEAS].write_index == 0 && !h.ring_status[RING_MEAS].halted,
            "ring did not restart after its writes were answered");
    h.host_enable[RING_MEAS] = 1;
    for (int k = 0; k < 5; k++) h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
    h.drain(RING_MEAS, 20000);
    h.check(
        h.consumed[RING_MEAS] == 5 && h.gaps[RING_MEAS] == 0 && h.ring_status[RING_MEAS].write_index == 5, $sformatf(
        "after in-flight restart: %0d consumed, index %0d", h.consumed[RING_MEAS], h.ring_status[RING_MEAS].write_index
        ));

    // A ring of one entry is always full
    $display("dma_rings: one-entry ring");
    h.host_enable[RING_TRACK] = 0;
    h.enable_ring(RING_TRACK, 1'b0);
    h.setup_ring(RING_TRACK, TRACK_BASE, 1, 1'b0, 0);
    h.enable_ring(RING_TRACK, 1'b1);
    for (int k = 0; k < 3; k++) h.offer(RING_TRACK, h.random_entry(ENTRY_TYPE_TRACK));
    repeat (50) @(posedge h.clk);
    h.check(h.ring_status[RING_TRACK].drop_count == 3 && h.ring_status[RING_TRACK].write_index == 0,
            "one-entry ring wrote an entry");

    repeat (100) @(posedge h.clk);
    h.check(h.mem.max_outstanding <= 8, $sformatf("outstanding %0d", h.mem.max_outstanding));
    h.check(h.mem.errors == 0, "memory model protocol errors");
    $display("dma_rings: max outstanding %0d, bursts %0d", h.mem.max_outstanding, h.mem.bursts_done);
    $display("dma_rings: %0d passed, %0d failed", h.checks - h.errors, h.errors + h.mem.errors);
    $finish;
  end
end
