// Tracking and raw rings filled to their read index

if (1) begin : dma_ring_full
  bit selected = kg_tb_test_pkg::picked("dma_ring_full");

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam longint MEAS_BASE = 64'h40_0000_0000;
  localparam longint TRACK_BASE = 64'h40_0010_0000;
  localparam longint RAW_BASE = 64'h40_0020_0000;
  localparam int MEAS_SIZE = 40;
  localparam int TRACK_SIZE = 12;
  localparam int RAW_SIZE = 4;
  localparam int TRACK_OFFERED = 30;
  localparam int RAW_BLOCKS = 7;
  localparam int PER_BLOCK = RAW_PAYLOAD_BYTES * 8 / RAW_SAMPLE_W;

  string seed_name;
  int unsigned seed;

  // Stop a hung run
  initial if (selected) begin
    repeat (WATCHDOG_CYCLES) @(posedge h.clk);
    $fatal(1, "dma_ring_full: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // Compare a raw block in memory with the samples sent
  task automatic check_raw_block(int index, longint seq, longint first, string name);
    entry_t block;
    logic [RAW_PAYLOAD_BYTES*8-1:0] payload;
    int bad;
    block = h.mem.read_entry(h.entry_addr(RING_RAW, index));
    payload = block[511:128];
    h.check(block[7:0] == ENTRY_TYPE_RAW && block[23:16] == 8'(RAW_SOURCE_FIFO) && int'(block[31:24]) ==
                RAW_PAYLOAD_BYTES, $sformatf("%s: header %h", name, block[31:0]));
    h.check(longint'(block[63:32]) == seq, $sformatf("%s: seq %0d, want %0d", name, block[63:32], seq));
    h.check(longint'({block[111:96], block[95:64]}) == first, $sformatf(
            "%s: first sample %0d, want %0d", name, {block[111:96], block[95:64]}, first));
    bad = 0;
    for (int k = 0; k < PER_BLOCK; k++) begin
      if (payload[k*RAW_SAMPLE_W+:RAW_SAMPLE_W] != h.raw_history[first+k][0]) bad++;
    end
    h.check(bad == 0, $sformatf("%s: %0d samples differ", name, bad));
  endtask

  task automatic arm_counted(longint start, int blocks);
    h.raw_cfg.source <= RAW_SOURCE_FIFO;
    h.raw_cfg.antenna <= '0;
    h.raw_cfg.start_sample <= sample_n_t'(start);
    h.raw_cfg.length_blocks <= blocks;
    h.raw_cfg.continuous <= 1'b0;
    h.raw_cfg.arm <= 1'b1;
    @(posedge h.clk);
  endtask

  initial if (selected) begin
    int drops_before;
    int events_before;
    longint start;
    longint armed;
    longint limit;

    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = h.seed_of(seed_name);
    void'($urandom(seed));
    $display("dma_ring_full: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    h.reset_for(5);
    h.setup_ring(RING_MEAS, MEAS_BASE, MEAS_SIZE, 1'b0, 0);
    h.setup_ring(RING_TRACK, TRACK_BASE, TRACK_SIZE, 1'b0, 0);
    h.setup_ring(RING_RAW, RAW_BASE, RAW_SIZE, 1'b0, 0);
    for (int r = 0; r < NUM_RINGS; r++) h.enable_ring(r, 1'b1);
    h.host_enable[RING_MEAS] = 1;

    // Fill the tracking ring while the host reads only the measurement ring
    $display("dma_ring_full: tracking ring, %0d entries offered to %0d places", TRACK_OFFERED, TRACK_SIZE - 1);
    events_before = h.drop_events;
    for (int k = 0; k < TRACK_OFFERED; k++) begin
      h.offer_both(h.random_entry(ENTRY_TYPE_MEAS), h.random_entry(ENTRY_TYPE_TRACK));
      repeat (10) @(posedge h.clk);
    end
    h.drain(RING_MEAS, 20000);
    repeat (200) @(posedge h.clk);
    h.check(int'(h.ring_status[RING_TRACK].write_index) == TRACK_SIZE - 1, $sformatf(
            "full tracking ring at index %0d", h.ring_status[RING_TRACK].write_index));
    h.check(int'(h.ring_status[RING_TRACK].drop_count) == TRACK_OFFERED - (TRACK_SIZE - 1), $sformatf(
            "tracking ring dropped %0d", h.ring_status[RING_TRACK].drop_count));
    h.check(h.ring_status[RING_TRACK].dropped && !h.ring_status[RING_TRACK].halted, "tracking ring flags");
    h.check(h.drop_events - events_before == TRACK_OFFERED - (TRACK_SIZE - 1), $sformatf(
            "%0d drop events for the tracking ring", h.drop_events - events_before));
    h.check(h.consumed[RING_MEAS] == TRACK_OFFERED && h.ring_status[RING_MEAS].drop_count == 0,
            "measurement ring held back by the full tracking ring");

    // The host reads the kept entries, then sees the drops as one gap
    h.host_enable[RING_TRACK] = 1;
    h.offer(RING_TRACK, h.random_entry(ENTRY_TYPE_TRACK));
    h.drain(RING_TRACK, 20000);
    h.check(h.consumed[RING_TRACK] == TRACK_SIZE && h.gaps[RING_TRACK] == TRACK_OFFERED - (TRACK_SIZE - 1), $sformatf(
            "tracking host read %0d entries with a gap of %0d", h.consumed[RING_TRACK], h.gaps[RING_TRACK]));
    h.check(int'(h.ring_status[RING_TRACK].drop_count) == TRACK_OFFERED - (TRACK_SIZE - 1),
            "tracking drops counted after the ring emptied");

    // Capture more raw blocks than the raw ring holds
    $display("dma_ring_full: raw ring, %0d blocks of %0d samples to %0d places", RAW_BLOCKS, PER_BLOCK, RAW_SIZE - 1);
    h.samples_on = 1'b1;
    repeat (20 * CYCLES_PER_SAMPLE) @(posedge h.clk);
    events_before = h.drop_events;
    start = longint'(h.sample_now) + 20;
    armed = h.cycle;
    arm_counted(start, RAW_BLOCKS);
    repeat (3) @(posedge h.clk);
    h.check(h.raw_status.busy, "raw capture not busy");

    // The capture runs at the sample rate although the ring is full
    limit = (start - longint'(h.sample_now) + RAW_BLOCKS * PER_BLOCK + 4) * CYCLES_PER_SAMPLE + 100;
    while (h.raw_status.busy && h.cycle - armed < limit) @(posedge h.clk);
    h.check(!h.raw_status.busy, $sformatf("raw capture still busy after %0d cycles", limit));
    repeat (100) @(posedge h.clk);
    h.check(h.raw_status.blocks_done == 32'(RAW_BLOCKS), $sformatf("blocks_done %0d", h.raw_status.blocks_done));
    h.check(int'(h.ring_status[RING_RAW].write_index) == RAW_SIZE - 1, $sformatf(
            "full raw ring at index %0d", h.ring_status[RING_RAW].write_index));
    h.check(int'(h.ring_status[RING_RAW].drop_count) == RAW_BLOCKS - (RAW_SIZE - 1), $sformatf(
            "raw ring dropped %0d", h.ring_status[RING_RAW].drop_count));
    h.check(h.ring_status[RING_RAW].dropped && !h.ring_status[RING_RAW].halted, "raw ring flags");
    h.check(h.drop_events - events_before == RAW_BLOCKS - (RAW_SIZE - 1), $sformatf(
            "%0d drop events for the raw ring", h.drop_events - events_before));
    for (int b = 0; b < RAW_SIZE - 1; b++) begin
      check_raw_block(b, b, start + longint'(b) * PER_BLOCK, $sformatf("kept block %0d", b));
    end

    // Free the ring, and the next block carries the sequence number after the drops
    h.raw_cfg.arm <= 1'b0;
    h.ring_cfg[RING_RAW].read_index <= RING_INDEX_W'(RAW_SIZE - 1);
    repeat (3) @(posedge h.clk);
    start = longint'(h.sample_now) + 10;
    arm_counted(start, 1);
    while (int'(h.ring_status[RING_RAW].write_index) != 0 && h.cycle - armed < WATCHDOG_CYCLES) @(posedge h.clk);
    check_raw_block(RAW_SIZE - 1, RAW_BLOCKS, start, "block after the drops");
    h.check(int'(h.ring_status[RING_RAW].drop_count) == RAW_BLOCKS - (RAW_SIZE - 1), "raw drops after the ring emptied");
    h.raw_cfg.arm <= 1'b0;
    h.samples_on = 1'b0;

    repeat (100) @(posedge h.clk);
    h.check(h.mem.errors == 0, "memory model protocol errors");
    $display("dma_ring_full: %0d passed, %0d failed", h.checks - h.errors, h.errors + h.mem.errors);
    $finish;
  end
end
