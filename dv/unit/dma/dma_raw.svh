// Raw capture blocks from both sample sources, and across the wrap of the sample counter

if (1) begin : dma_raw
  bit selected = kg_tb_test_pkg::picked("dma_raw");
  bit selected_wrap = kg_tb_test_pkg::picked("dma_raw_wrap");

  localparam int WATCHDOG_CYCLES = 600_000;
  localparam longint RAW_BASE = 64'h30_0000_0000;
  localparam int RAW_SIZE = 8;
  localparam int DECIM_W = 4;
  localparam longint WRAP = 64'h1_0000_0000_0000;
  localparam longint HALF_RANGE = 64'h8000_0000_0000;

  string seed_name;
  int unsigned seed;
  int read_index;
  longint expected_seq;

  // Stop a hung run
  initial if (selected || selected_wrap) begin
    repeat (WATCHDOG_CYCLES) @(posedge h.clk);
    $fatal(1, "%s: watchdog after %0d cycles", kg_tb_test_pkg::test_name(), WATCHDOG_CYCLES);
  end

  // Sample number modulo the 48-bit counter
  function automatic longint wrapped(longint n);
    return longint'(sample_n_t'(n));
  endfunction

  function automatic int bits_of(raw_source_e source);
    return (source == RAW_SOURCE_DECIM) ? DECIM_W : RAW_SAMPLE_W;
  endfunction

  function automatic int step_of(raw_source_e source);
    return (source == RAW_SOURCE_DECIM) ? DECIMATION : 1;
  endfunction

  function automatic int per_block(raw_source_e source);
    return RAW_PAYLOAD_BYTES * 8 / bits_of(source);
  endfunction

  // Wait for a block and take it from the ring
  task automatic take_block(output entry_t block);
    int waited = 0;
    while (int'(h.ring_status[RING_RAW].write_index) == read_index && waited < 20000) begin
      @(posedge h.clk);
      waited++;
    end
    h.check(waited < 20000, "no raw block arrived");
    block = h.mem.read_entry(h.entry_addr(RING_RAW, read_index));
    read_index = (read_index + 1) % RAW_SIZE;
    h.ring_cfg[RING_RAW].read_index <= RING_INDEX_W'(read_index);
  endtask

  // Compare a block with the samples the sources sent
  task automatic check_block(entry_t block, longint first, int count, raw_source_e source, int antenna, string name);
    logic [RAW_PAYLOAD_BYTES*8-1:0] payload;
    longint sample;
    int width;
    int used_bits;
    width   = bits_of(source);
    payload = block[511:128];
    sample  = longint'({block[111:96], block[95:64]});
    h.check(block[7:0] == ENTRY_TYPE_RAW, $sformatf("%s: entry type %h", name, block[7:0]));
    h.check(int'(block[15:8]) == antenna, $sformatf("%s: antenna %0d", name, block[15:8]));
    h.check(block[23:16] == 8'(source), $sformatf("%s: source %0d", name, block[23:16]));
    h.check(int'(block[31:24]) == (count * width + 7) / 8, $sformatf(
            "%s: valid_bytes %0d for %0d samples", name, block[31:24], count));
    h.check(longint'(block[63:32]) == expected_seq, $sformatf("%s: seq %0d, want %0d", name, block[63:32], expected_seq
            ));
    h.check(block[127:112] == '0, $sformatf("%s: reserved bits", name));
    h.check(sample == wrapped(first), $sformatf("%s: first sample %0d, want %0d", name, sample, wrapped(first)));
    expected_seq++;
    for (int k = 0; k < count; k++) begin
      longint n;
      logic [7:0] want;
      n = wrapped(first + longint'(k) * step_of(source));
      if (source == RAW_SOURCE_DECIM) want = 8'(h.decim_history[n][antenna]);
      else want = 8'(h.raw_history[n][antenna]);
      for (int b = 0; b < width; b++) begin
        if (payload[k*width+b] != want[b]) begin
          h.check(0, $sformatf("%s: sample %0d (n %0d) bit %0d", name, k, n, b));
          break;
        end
      end
    end
    used_bits = count * width;
    for (int b = used_bits; b < RAW_PAYLOAD_BYTES * 8; b++) begin
      if (payload[b] != 1'b0) begin
        h.check(0, $sformatf("%s: unused payload bit %0d set", name, b));
        break;
      end
    end
    h.checks++;
  endtask

  // Next sample of a source at or after a sample number
  function automatic longint first_at(longint start, raw_source_e source);
    if (source == RAW_SOURCE_FIFO) return start;

    // Search one decimation step only, so a missing sample fails a check instead of looping in zero time
    for (longint n = start; n < start + DECIMATION; n++) begin
      if (h.decim_history.exists(wrapped(n))) return wrapped(n);
    end
    h.check(0, $sformatf("no decimated sample within %0d samples of %0d", DECIMATION, start));
    return start;
  endfunction

  task automatic arm(raw_source_e source, int antenna, longint start, int length, bit continuous);
    h.raw_cfg.source <= source;
    h.raw_cfg.antenna <= ANTENNA_W'(antenna);
    h.raw_cfg.start_sample <= sample_n_t'(start);
    h.raw_cfg.length_blocks <= length;
    h.raw_cfg.continuous <= continuous;
    h.raw_cfg.arm <= 1'b1;
    @(posedge h.clk);
  endtask

  task automatic disarm();
    h.raw_cfg.arm <= 1'b0;
    repeat (3) @(posedge h.clk);
  endtask

  // Counted capture from a future start sample
  task automatic counted(raw_source_e source, int antenna, int blocks);
    counted_from(source, antenna, longint'(h.sample_now) + 37, blocks);
  endtask

  task automatic counted_from(raw_source_e source, int antenna, longint start, int blocks);
    longint first;
    entry_t block;
    int captured_antenna;
    string name;
    name = $sformatf("counted %s", source.name());
    captured_antenna = (NUM_ANTENNAS > 1) ? antenna : 0;
    start = wrapped(start);
    $display("%s: %s, antenna %0d, start %0d at sample %0d, %0d blocks", kg_tb_test_pkg::test_name(), name,
             antenna, start, h.sample_now, blocks);
    arm(source, antenna, start, blocks, 1'b0);
    repeat (3) @(posedge h.clk);
    h.check(h.raw_status.busy, "busy not set");
    for (int b = 0; b < blocks; b++) begin
      take_block(block);
      if (b == 0) first = first_at(start, source);
      check_block(block, first + longint'(b) * per_block(source) * step_of(source), per_block(source), source,
                  captured_antenna, $sformatf("%s block %0d", name, b));
    end
    repeat (20) @(posedge h.clk);
    h.check(!h.raw_status.busy, "busy after the last block");
    h.check(h.raw_status.blocks_done == 32'(blocks), $sformatf("blocks_done %0d", h.raw_status.blocks_done));
    h.check(int'(h.ring_status[RING_RAW].write_index) == read_index, "extra block written");
    disarm();
  endtask

  // Continuous capture from the past, stopped inside a block
  task automatic continuous_stop(raw_source_e source, int antenna, int extra_samples);
    longint armed_at;
    longint first;
    entry_t block;
    int captured_antenna;
    string name;
    name = $sformatf("continuous %s", source.name());
    captured_antenna = (NUM_ANTENNAS > 1) ? antenna : 0;
    armed_at = longint'(h.sample_now);
    $display("dma_raw: %s, start in the past, stop after 2 blocks and %0d samples", name, extra_samples);
    arm(source, antenna, 5, 0, 1'b1);

    // Clear arm a few samples into the third block
    wait (h.raw_status.blocks_done == 2);
    repeat (extra_samples * step_of(source) * CYCLES_PER_SAMPLE + 3) @(posedge h.clk);
    h.raw_cfg.arm <= 1'b0;

    for (int b = 0; b < 2; b++) begin
      take_block(block);
      if (b == 0) begin
        first = longint'({block[111:96], block[95:64]});
        h.check(first > armed_at && first <= armed_at + 2 * step_of(source) + 1, $sformatf(
                "%s: first sample %0d after arm at %0d", name, first, armed_at));
        h.check(first == first_at(first, source), $sformatf("%s: first sample not a source sample", name));
      end
      check_block(block, first + longint'(b) * per_block(source) * step_of(source), per_block(source), source,
                  captured_antenna, $sformatf("%s block %0d", name, b));
    end
    if (extra_samples > 0) begin
      take_block(block);
      check_block(block, first + 2 * longint'(per_block(source)) * step_of(source), extra_samples, source,
                  captured_antenna, $sformatf("%s last block", name));
    end
    repeat (20) @(posedge h.clk);
    h.check(!h.raw_status.busy, "busy after stop");
    h.check(h.raw_status.blocks_done == ((extra_samples > 0) ? 3 : 2), "blocks_done after stop");
    h.check(int'(h.ring_status[RING_RAW].write_index) == read_index, "extra block after stop");
  endtask

  // Counted capture of zero blocks, which starts and ends at once
  task automatic zero_length(raw_source_e source, int antenna);
    longint start;
    int captured_antenna;
    captured_antenna = (NUM_ANTENNAS > 1) ? antenna : 0;
    start = longint'(h.sample_now) + 20;
    $display("dma_raw: zero length after a capture of %0d blocks", h.raw_status.blocks_done);
    h.check(h.raw_status.blocks_done != 0, "no block counted before the zero-length capture");
    arm(source, antenna, start, 0, 1'b0);
    repeat (50) @(posedge h.clk);
    h.check(h.raw_status.blocks_done == 0, $sformatf("blocks_done %0d after a zero-length start",
                                                      h.raw_status.blocks_done));
    h.check(!h.raw_status.busy, "zero-length capture busy");

    // Peek at the latched fields, since a capture without blocks shows them nowhere else
    h.check(h.dut.u_raw_capture.source == source && int'(h.dut.u_raw_capture.antenna) == captured_antenna &&
                longint'(h.dut.u_raw_capture.start_sample) == start && h.dut.u_raw_capture.length_blocks == 0 &&
                !h.dut.u_raw_capture.continuous, "zero-length capture did not latch its fields");
    repeat (2 * per_block(source) * step_of(source) * CYCLES_PER_SAMPLE) @(posedge h.clk);
    h.check(!h.raw_status.busy && h.raw_status.blocks_done == 0, "zero-length capture still running");
    h.check(int'(h.ring_status[RING_RAW].write_index) == read_index, "zero length made a block");
  endtask

  initial if (selected) begin
    entry_t block;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = h.seed_of(seed_name);
    void'($urandom(seed));
    $display("dma_raw: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    h.reset_for(5);
    h.setup_ring(RING_RAW, RAW_BASE, RAW_SIZE, 1'b0, 0);
    h.enable_ring(RING_RAW, 1'b1);
    h.mem.w_half_mode = 1;
    read_index = 0;
    expected_seq = 0;
    h.samples_on = 1'b1;
    repeat (100 * CYCLES_PER_SAMPLE) @(posedge h.clk);

    counted(RAW_SOURCE_FIFO, 1, 3);
    counted(RAW_SOURCE_DECIM, 0, 2);
    counted(RAW_SOURCE_DECIM, 1, 1);
    continuous_stop(RAW_SOURCE_FIFO, 0, 5);
    disarm();
    continuous_stop(RAW_SOURCE_DECIM, 1, 3);
    disarm();
    continuous_stop(RAW_SOURCE_FIFO, 1, 0);
    disarm();

    // Start a zero length after a finished capture
    counted(RAW_SOURCE_FIFO, 0, 1);
    zero_length(RAW_SOURCE_DECIM, 1);
    disarm();

    // Clearing arm before the start sample writes nothing
    $display("dma_raw: stop before the start sample");
    arm(RAW_SOURCE_FIFO, 0, longint'(h.sample_now) + 1000, 2, 1'b0);
    repeat (100 * CYCLES_PER_SAMPLE) @(posedge h.clk);
    h.check(h.raw_status.busy, "waiting capture not busy");
    disarm();
    repeat (500 * CYCLES_PER_SAMPLE) @(posedge h.clk);
    h.check(!h.raw_status.busy && int'(h.ring_status[RING_RAW].write_index) == read_index,
            "stopped capture made a block");

    // A held arm does not start a second capture
    $display("dma_raw: held arm");
    arm(RAW_SOURCE_FIFO, 0, longint'(h.sample_now) + 10, 1, 1'b0);
    take_block(block);
    check_block(block, longint'({block[111:96], block[95:64]}), per_block(RAW_SOURCE_FIFO), RAW_SOURCE_FIFO, 0,
                "held arm block");
    repeat (3 * RAW_PAYLOAD_BYTES * 8 / RAW_SAMPLE_W * CYCLES_PER_SAMPLE) @(posedge h.clk);
    h.check(int'(h.ring_status[RING_RAW].write_index) == read_index, "held arm restarted the capture");
    disarm();

    h.check(h.ring_status[RING_RAW].drop_count == 0, "raw ring dropped blocks");
    h.check(h.mem.errors == 0, "memory model protocol errors");
    $display("dma_raw: %0d passed, %0d failed", h.checks - h.errors, h.errors + h.mem.errors);
    $finish;
  end

  // Move sample time between two samples while no capture runs. The sample numbers come round again,
  // so forget the samples sent so far
  task automatic move_time(longint sample);
    @(negedge h.clk);
    h.sample_now = sample_n_t'(sample);
    h.raw_history.delete();
    h.decim_history.delete();
    $display("dma_raw_wrap: sample time moved to %h", h.sample_now);
  endtask

  // Counted capture from a start sample already past, across the wrap
  task automatic past_start(raw_source_e source, int antenna, longint start, int blocks);
    longint armed_at;
    longint first;
    longint lead;
    entry_t block;
    int captured_antenna;
    string name;
    name = $sformatf("past start %s", source.name());
    captured_antenna = (NUM_ANTENNAS > 1) ? antenna : 0;
    armed_at = longint'(h.sample_now);
    $display("dma_raw_wrap: %s, start %0d at sample %0d, %0d blocks", name, wrapped(start), armed_at, blocks);
    arm(source, antenna, wrapped(start), blocks, 1'b0);
    for (int b = 0; b < blocks; b++) begin
      take_block(block);
      if (b == 0) begin
        first = longint'({block[111:96], block[95:64]});
        lead = wrapped(first - armed_at);
        h.check(lead >= 1 && lead <= 2 * step_of(source) + 1, $sformatf("%s: first sample %0d after arm at %0d", name,
                                                                         first, armed_at));
        h.check(first == first_at(first, source), $sformatf("%s: first sample not a source sample", name));
      end
      check_block(block, first + longint'(b) * per_block(source) * step_of(source), per_block(source), source,
                  captured_antenna, $sformatf("%s block %0d", name, b));
    end
    repeat (20) @(posedge h.clk);
    h.check(!h.raw_status.busy, "busy after the last block");
    h.check(int'(h.ring_status[RING_RAW].write_index) == read_index, "extra block written");
    disarm();
  endtask

  // A sample is taken once the start does not lie after it, so a start half the count ahead is past
  function automatic bit start_reached(longint n, longint start);
    return wrapped(n - start) <= HALF_RANGE;
  endfunction

  // Next sample the source will send
  function automatic longint next_sample(raw_source_e source);
    if (source == RAW_SOURCE_FIFO) return wrapped(longint'(h.sample_now) + 1);
    return wrapped(longint'(h.sample_now) + DECIMATION - h.decim_phase);
  endfunction

  // Arm with sample time held, so the first sample the capture sees is known, and compare with the model
  task automatic start_ahead(raw_source_e source, int antenna, longint ahead);
    longint next;
    longint start;
    longint first;
    bit found;
    int window;
    entry_t block;
    int captured_antenna;
    string name;
    name = $sformatf("start %0h ahead %s", ahead, source.name());
    captured_antenna = (NUM_ANTENNAS > 1) ? antenna : 0;
    window = per_block(source) + 2;

    // Hold sample time and arm
    h.samples_on = 1'b0;
    repeat (2 * CYCLES_PER_SAMPLE) @(posedge h.clk);
    next = next_sample(source);
    start = wrapped(next + ahead);
    arm(source, antenna, start, 1, 1'b0);
    repeat (3) @(posedge h.clk);
    h.check(h.raw_status.busy, $sformatf("%s: busy not set", name));

    // Find the first sample the model takes
    found = 1'b0;
    for (int k = 0; k < window && !found; k++) begin
      first = wrapped(next + longint'(k) * step_of(source));
      found = start_reached(first, start);
    end
    $display("dma_raw_wrap: %s, start %0h, next sample %0h, %s", name, start, next,
             found ? $sformatf("first %0h", first) : "waits");
    h.samples_on = 1'b1;

    if (found) begin
      take_block(block);
      check_block(block, first, per_block(source), source, captured_antenna, name);
      repeat (20) @(posedge h.clk);
      h.check(!h.raw_status.busy, $sformatf("%s: busy after the block", name));
    end else begin
      repeat ((window + 1) * step_of(source) * CYCLES_PER_SAMPLE) @(posedge h.clk);
      h.check(h.raw_status.busy && h.raw_status.blocks_done == 0 &&
                  int'(h.ring_status[RING_RAW].write_index) == read_index, $sformatf(
              "%s: capture started before its start sample", name));
    end
    disarm();
  endtask

  initial if (selected_wrap) begin
    int blocks;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = h.seed_of(seed_name);
    void'($urandom(seed));
    $display("dma_raw_wrap: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    h.reset_for(5);
    h.setup_ring(RING_RAW, RAW_BASE, RAW_SIZE, 1'b0, 0);
    h.enable_ring(RING_RAW, 1'b1);
    h.mem.w_half_mode = 1;
    read_index = 0;
    expected_seq = 0;
    h.sample_now = sample_n_t'(WRAP - 300);
    h.samples_on = 1'b1;
    repeat (10 * CYCLES_PER_SAMPLE) @(posedge h.clk);

    // Arm before the wrap for a start after it
    counted_from(RAW_SOURCE_FIFO, 0, 100, 1);
    move_time(WRAP - 300);
    counted_from(RAW_SOURCE_DECIM, 1, 100, 1);

    // Capture blocks that run across the wrap
    move_time(WRAP - 600);
    blocks = 300 / per_block(RAW_SOURCE_FIFO) + 2;
    counted_from(RAW_SOURCE_FIFO, 1, WRAP - 300, blocks);
    move_time(WRAP - 600);
    blocks = 300 / (per_block(RAW_SOURCE_DECIM) * DECIMATION) + 2;
    counted_from(RAW_SOURCE_DECIM, 0, WRAP - 300, blocks);

    // A start just before the wrap is past once the counter has wrapped
    past_start(RAW_SOURCE_DECIM, 1, WRAP - 20, 1);
    past_start(RAW_SOURCE_FIFO, 0, WRAP - 20, 1);

    // A start half the count ahead is past, and one a sample nearer waits
    start_ahead(RAW_SOURCE_FIFO, 0, HALF_RANGE);
    start_ahead(RAW_SOURCE_FIFO, 1, HALF_RANGE - 1);
    start_ahead(RAW_SOURCE_DECIM, 1, HALF_RANGE);
    start_ahead(RAW_SOURCE_DECIM, 0, HALF_RANGE - 1);

    h.check(h.ring_status[RING_RAW].drop_count == 0, "raw ring dropped blocks");
    h.check(h.mem.errors == 0, "memory model protocol errors");
    $display("dma_raw_wrap: %0d passed, %0d failed", h.checks - h.errors, h.errors + h.mem.errors);
    $finish;
  end
end
