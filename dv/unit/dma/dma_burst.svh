// Every channel dumping in one burst with an epoch, write-backs and raw capture

if (1) begin : dma_burst
  bit selected = kg_tb_test_pkg::picked("dma_burst");

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint MEAS_BASE = 64'h50_0000_0000;
  localparam longint TRACK_BASE = 64'h50_0010_0000;
  localparam longint RAW_BASE = 64'h50_0020_0000;
  localparam longint MEAS_WRITEBACK = 64'h60_0000_0000;
  localparam longint TRACK_WRITEBACK = 64'h60_0000_0014;
  localparam longint RAW_WRITEBACK = 64'h60_0000_0028;
  localparam int RING_SIZE = 512;
  localparam int DUMP_SPACING = 16;
  localparam int BURSTS = 4;
  localparam int BURST_GAP = 6000;
  localparam int EPOCH_LEAD_MAX = 64;

  string seed_name;
  int unsigned seed;
  int peak_level[NUM_RINGS];

  // Stop a hung run
  initial if (selected) begin
    repeat (WATCHDOG_CYCLES) @(posedge h.clk);
    $fatal(1, "dma_burst: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // Watch the peak FIFO levels
  initial if (selected) begin
    for (int r = 0; r < NUM_RINGS; r++) peak_level[r] = 0;
    forever begin
      @(posedge h.clk);
      if (!h.rst_n) continue;
      if (int'(h.dut.g_ring[RING_MEAS].u_ring.level) > peak_level[RING_MEAS])
        peak_level[RING_MEAS] = int'(h.dut.g_ring[RING_MEAS].u_ring.level);
      if (int'(h.dut.g_ring[RING_TRACK].u_ring.level) > peak_level[RING_TRACK])
        peak_level[RING_TRACK] = int'(h.dut.g_ring[RING_TRACK].u_ring.level);
      if (int'(h.dut.g_ring[RING_RAW].u_ring.level) > peak_level[RING_RAW])
        peak_level[RING_RAW] = int'(h.dut.g_ring[RING_RAW].u_ring.level);
    end
  end

  // Queue an epoch of every channel, sent one record per cycle
  task automatic send_epoch();
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      entry_t entry;
      entry = h.random_entry(ENTRY_TYPE_MEAS);
      h.offered[RING_MEAS].push_back(entry);
      h.send_queue[RING_MEAS].push_back(entry);
    end
  endtask

  // Send a dump of every channel at the loop engine's pace
  task automatic send_dumps();
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      entry_t entry;
      entry = h.random_entry(ENTRY_TYPE_TRACK);
      h.offered[RING_TRACK].push_back(entry);
      h.send_queue[RING_TRACK].push_back(entry);
      repeat (DUMP_SPACING) @(posedge h.clk);
    end
  endtask

  initial if (selected) begin
    int lead;

    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = h.seed_of(seed_name);
    void'($urandom(seed));
    $display("dma_burst: build %s, seed %s (%0d), %0d channels", BUILD_NAME, seed_name, seed, NUM_CHANNELS);

    // Set up the rings with write-backs, and half write backpressure
    h.reset_for(5);
    h.setup_ring(RING_MEAS, MEAS_BASE, RING_SIZE, 1'b1, MEAS_WRITEBACK);
    h.setup_ring(RING_TRACK, TRACK_BASE, RING_SIZE, 1'b1, TRACK_WRITEBACK);
    h.setup_ring(RING_RAW, RAW_BASE, RING_SIZE, 1'b1, RAW_WRITEBACK);
    for (int r = 0; r < NUM_RINGS; r++) h.enable_ring(r, 1'b1);
    for (int r = 0; r < NUM_RINGS; r++) h.host_enable[r] = 1;
    h.host_check_content[RING_RAW] = 0;
    h.mem.w_half_mode = 1;
    h.mem.b_delay_max = 24;

    // Run the raw capture at the full rate of the sample FIFO
    h.samples_on = 1'b1;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge h.clk);
    h.raw_cfg.source <= RAW_SOURCE_FIFO;
    h.raw_cfg.antenna <= '0;
    h.raw_cfg.start_sample <= sample_n_t'(longint'(h.sample_now) + 2);
    h.raw_cfg.length_blocks <= 0;
    h.raw_cfg.continuous <= 1'b1;
    h.raw_cfg.arm <= 1'b1;
    repeat (2000) @(posedge h.clk);
    h.check(h.raw_status.busy, "raw capture not busy");

    // Let the epoch lead the dumps by a random few cycles
    for (int b = 0; b < BURSTS; b++) begin
      lead = $urandom_range(EPOCH_LEAD_MAX, 0);
      $display("dma_burst: burst %0d, epoch %0d cycles ahead of %0d dumps", b, lead, NUM_CHANNELS);
      send_epoch();
      repeat (lead) @(posedge h.clk);
      send_dumps();
      repeat (BURST_GAP) @(posedge h.clk);
    end

    // Stop the capture and let every ring empty
    h.raw_cfg.arm <= 1'b0;
    repeat (100) @(posedge h.clk);
    h.samples_on = 1'b0;
    h.drain(RING_MEAS, 40000);
    h.drain(RING_TRACK, 40000);
    repeat (2000) @(posedge h.clk);

    $display("dma_burst: peak FIFO levels meas %0d, track %0d, raw %0d", peak_level[RING_MEAS],
             peak_level[RING_TRACK], peak_level[RING_RAW]);
    $display("dma_burst: %0d raw blocks, %0d written", h.raw_status.blocks_done, h.consumed[RING_RAW]);
    for (int r = 0; r < NUM_RINGS; r++) begin
      h.check(h.ring_status[r].drop_count == 0 && !h.ring_status[r].dropped && !h.ring_status[r].halted, $sformatf(
              "ring %0d dropped %0d", r, h.ring_status[r].drop_count));
      h.check(h.gaps[r] == 0, $sformatf("ring %0d sequence gaps %0d", r, h.gaps[r]));
    end
    h.check(h.consumed[RING_MEAS] == BURSTS * NUM_CHANNELS && h.consumed[RING_TRACK] == BURSTS * NUM_CHANNELS,
            $sformatf("records written: %0d meas, %0d track", h.consumed[RING_MEAS], h.consumed[RING_TRACK]));
    h.check(h.consumed[RING_RAW] == int'(h.raw_status.blocks_done), $sformatf(
            "raw blocks written %0d of %0d", h.consumed[RING_RAW], h.raw_status.blocks_done));

    // Check that the survey burst went past the earlier depth of 8, which dropped records
    if (NUM_CHANNELS > 16) begin
      h.check(peak_level[RING_TRACK] > 8, $sformatf(
              "tracking FIFO peaked at %0d, so the burst did not load the master", peak_level[RING_TRACK]));
    end
    h.check(h.drop_events == 0, $sformatf("%0d drop events", h.drop_events));
    h.check(h.mem.errors == 0, "memory model protocol errors");
    $display("dma_burst: %0d passed, %0d failed", h.checks - h.errors, h.errors + h.mem.errors);
    $finish;
  end
end
