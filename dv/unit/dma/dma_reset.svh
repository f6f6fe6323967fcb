// Core reset in mid-burst with the memory reset alongside

if (1) begin : dma_reset
  bit selected = kg_tb_test_pkg::picked("dma_reset");

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint MEAS_BASE = 64'h40_0000_0000;
  localparam longint TRACK_BASE = 64'h40_0001_0000;
  localparam longint RAW_BASE = 64'h40_0002_0000;
  localparam longint MEAS_WRITEBACK = 64'h41_0000_0008;
  localparam int MEAS_SIZE = 32;
  localparam int TRACK_SIZE = 16;
  localparam int RAW_SIZE = 8;
  localparam int ROUNDS = 6;

  string seed_name;
  int unsigned seed;

  // Stop a hung run
  initial if (selected) begin
    repeat (WATCHDOG_CYCLES) @(posedge h.clk);
    $fatal(1, "dma_reset: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic setup_all();
    h.setup_ring(RING_MEAS, MEAS_BASE, MEAS_SIZE, 1'b1, MEAS_WRITEBACK);
    h.setup_ring(RING_TRACK, TRACK_BASE, TRACK_SIZE, 1'b0, 0);
    h.setup_ring(RING_RAW, RAW_BASE, RAW_SIZE, 1'b0, 0);
    h.ring_cfg[RING_MEAS].enable  <= 1'b1;
    h.ring_cfg[RING_TRACK].enable <= 1'b1;
    h.ring_cfg[RING_RAW].enable   <= 1'b1;
  endtask

  // Keep both record rings busy in the background
  bit traffic_on;
  initial if (selected) begin
    traffic_on = 0;
    forever begin
      @(posedge h.clk);
      if (traffic_on && h.rst_n) begin
        if ($urandom_range(1, 0) == 1) h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
        if ($urandom_range(3, 0) == 1) h.offer(RING_TRACK, h.random_entry(ENTRY_TYPE_TRACK));
        repeat ($urandom_range(6, 0)) @(posedge h.clk);
      end
    end
  end

  initial if (selected) begin
    int beats;
    entry_t first_entry;
    entry_t got;
    longint first_aw;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = h.seed_of(seed_name);
    void'($urandom(seed));
    $display("dma_reset: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    h.reset_for(5);
    h.samples_on = 1'b1;

    for (int round = 0; round < ROUNDS; round++) begin
      setup_all();
      repeat (3) @(posedge h.clk);
      for (int r = 0; r < NUM_RINGS; r++) h.host_enable[r] = 1;
      h.host_check_content[RING_RAW] = 0;
      h.mem.w_half_mode = (round % 2 == 1);

      // Run a raw capture and record traffic
      h.raw_cfg.source <= (round % 2 == 0) ? RAW_SOURCE_FIFO : RAW_SOURCE_DECIM;
      h.raw_cfg.continuous <= 1'b1;
      h.raw_cfg.start_sample <= '0;
      h.raw_cfg.arm <= 1'b1;
      traffic_on = 1;
      repeat ($urandom_range(1500, 300)) @(posedge h.clk);

      // Wait for a burst in flight
      beats = $urandom_range(2, 1);
      while (!(h.m_axi_wvalid && h.m_axi_wready && !h.m_axi_wlast)) @(posedge h.clk);
      repeat (beats - 1) @(posedge h.clk);
      $display("dma_reset: round %0d, reset in mid-burst at cycle %0d (%0d bursts answered, %0d outstanding)", round,
               h.cycle, h.mem.bursts_done, h.mem.outstanding);
      traffic_on = 0;
      for (int r = 0; r < NUM_RINGS; r++) h.host_enable[r] = 0;
      h.rst_n <= 1'b0;
      @(posedge h.clk);
      h.send_queue[RING_MEAS].delete();
      h.send_queue[RING_TRACK].delete();
      repeat ($urandom_range(3, 1)) @(posedge h.clk);
      h.raw_cfg.arm <= 1'b0;

      // Offer a record in the first cycle after reset
      h.mem.aw_stall_pct = 0;
      h.mem.w_stall_pct  = 0;
      h.mem.w_half_mode  = 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        h.offered[r].delete();
        h.last_seq[r] = -1;
        h.consumed[r] = 0;
        h.gaps[r] = 0;
        h.ring_cfg[r].read_index <= '0;
      end
      first_entry = h.random_entry(ENTRY_TYPE_MEAS);
      h.rst_n <= 1'b1;
      @(posedge h.clk);
      h.check(h.ring_status[RING_MEAS] == '0 && h.ring_status[RING_TRACK] == '0 && h.ring_status[RING_RAW] == '0,
              "ring status after reset");
      h.check(!h.raw_status.busy && h.raw_status.blocks_done == 0, "raw status after reset");
      first_aw = h.mem.aw_log.size();
      h.offer(RING_MEAS, first_entry);
      repeat (40) @(posedge h.clk);
      h.check(h.mem.aw_log.size() > first_aw && h.mem.aw_log[first_aw] == MEAS_BASE,
              "first write after reset not at the ring base");
      h.check(h.ring_status[RING_MEAS].write_index == 1, $sformatf(
              "write index %0d after the first write", h.ring_status[RING_MEAS].write_index));
      got = h.mem.read_entry(MEAS_BASE);
      first_entry[63:32] = '0;
      h.check(got == first_entry, "first entry after reset");
      h.check(h.mem.read_word(MEAS_WRITEBACK) == 1, "write-back after reset");
      h.mem.aw_stall_pct = 30;
      h.mem.w_stall_pct = 30;

      // Clean traffic after reset
      h.consumed[RING_MEAS] = 1;
      h.last_seq[RING_MEAS] = 0;
      h.ring_cfg[RING_MEAS].read_index <= 1;
      @(posedge h.clk);
      for (int r = 0; r < NUM_RINGS; r++) h.host_enable[r] = 1;
      h.host_check_content[RING_RAW] = 0;
      for (int k = 0; k < 40; k++) begin
        h.offer(RING_MEAS, h.random_entry(ENTRY_TYPE_MEAS));
        if (k % 3 == 0) h.offer(RING_TRACK, h.random_entry(ENTRY_TYPE_TRACK));
        repeat ($urandom_range(8, 2)) @(posedge h.clk);
      end
      h.drain(RING_MEAS, 20000);
      h.drain(RING_TRACK, 20000);
      h.check(h.ring_status[RING_MEAS].drop_count == 0 && h.gaps[RING_MEAS] == 0, "drops after reset");
      h.check(h.consumed[RING_MEAS] == 41, $sformatf("meas entries after reset %0d", h.consumed[RING_MEAS]));
      for (int r = 0; r < NUM_RINGS; r++) h.host_enable[r] = 0;
      repeat (20) @(posedge h.clk);

      // Leave the rings for the next round
      for (int r = 0; r < NUM_RINGS; r++) h.ring_cfg[r].enable <= 1'b0;
      repeat (20) @(posedge h.clk);
    end

    h.check(h.mem.errors == 0, "memory model protocol errors");
    $display("dma_reset: %0d passed, %0d failed", h.checks - h.errors, h.errors + h.mem.errors);
    $finish;
  end
end
