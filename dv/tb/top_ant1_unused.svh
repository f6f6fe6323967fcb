// Survey start-up with antenna 1 unused

if (1) begin : top_ant1_unused
  bit selected = kg_tb_test_pkg::picked("top_ant1_unused");

  longint release_time = -1;
  int rises_after;

  // Count antenna 1's rising edges after the last core release
  always @(posedge env.ant_clk[1]) begin
    if (release_time >= 0 && $time > release_time) rises_after++;
  end

  // Release the core at a core edge that leaves 0.2 to 1.9 core cycles to antenna 0's next edge, release antenna 0
  // there, and let antenna 1's clock rise the given number of times after the core release before it stops
  task automatic release_resets(int rises);
    longint edge_time;
    longint first_core;
    longint period;
    real elapsed;
    int candidates[$];
    int pick;
    longint gap;

    @(posedge env.ant_clk[0]);
    edge_time = $time;
    @(posedge env.clk_core);
    first_core = $time;
    @(posedge env.clk_core);
    period = $time - first_core;
    elapsed = real'(first_core - edge_time) / real'(period) + 1.0;

    // Pick the release edge, counted from this one
    for (int m = 1; m <= CYCLES_PER_SAMPLE; m++) begin
      real left = real'(CYCLES_PER_SAMPLE - m + 1) - elapsed;
      if (left >= 0.2 && left <= 1.9) candidates.push_back(m);
    end
    pick = candidates[env.random.range(0, candidates.size() - 1)];
    repeat (pick - 1) @(posedge env.clk_core);
    env.rst_core_n <= 1'b1;
    release_time = $time;
    rises_after = 0;
    env.u_source1.stop_after(rises);

    @(posedge env.ant_clk[0]);
    env.ant_rst_n[0] <= 1'b1;
    gap = $time - release_time;
    env.check(gap > 0 && gap <= 2 * period, $sformatf(
              "antenna 0 released %0d ps after the core (%0.2f core cycles)", gap, real'(gap) / real'(period)));

    // Wait well past antenna 1's last rise
    env.samples(4);
    env.check(rises_after == rises && env.ant_clk[1] == 1'b0, $sformatf(
              "antenna 1 clock rose %0d times after the core release and stopped low (%0d asked)", rises_after, rises));
    $display("[%0d] antenna 0 released %0.2f core cycles after the core, antenna 1 clock stopped after %0d rises",
             env.cycle, real'(gap) / real'(period), rises_after);
  endtask

  // Hold every reset with all clocks running, as at power-up
  task automatic hold_resets();
    @(posedge env.clk_core);
    env.rst_core_n <= 1'b0;
    env.rings_reset();
    @(posedge env.ant_clk[0]);
    env.ant_rst_n[0] <= 1'b0;
    env.u_source1.restart();
    env.samples(1);
    env.core_cycles(64);
  endtask

  // Front-end state of a running antenna 0 and an unused antenna 1
  task automatic check_state(string when);
    logic [31:0] value;
    env.read("STATUS", value);
    env.check(value[env.shift("STATUS_TIME_RUNNING")], $sformatf("%s: time running", when));
    env.read("FE_GAIN", value, 0);
    env.check(value[env.shift("FE_GAIN_PAIRED")], $sformatf("%s: antenna 0 shows time running", when));
    env.read("FE_GAIN", value, 1);
    env.check(!value[env.shift("FE_GAIN_PAIRED")], $sformatf("%s: antenna 1 unpaired", when));
    for (int antenna = 0; antenna < 2; antenna++) begin
      logic [31:0] overflow;
      logic [31:0] underrun;
      logic [31:0] realign;
      env.read("FE_OVERFLOW", overflow, antenna);
      env.read("FE_UNDERRUN", underrun, antenna);
      env.read("FE_REALIGN", realign, antenna);
      env.check(overflow == 0 && underrun == 0 && realign == 0, $sformatf(
                "%s: antenna %0d counts %0d overflows, %0d underruns, %0d realignments",
                when,
                antenna,
                overflow,
                underrun,
                realign
                ));
    end
    env.read("IRQ_STATUS", value);
    env.check(!value[IRQ_SAMPLE_ERROR] && !value[IRQ_REALIGN], $sformatf(
              "%s: no sample error or realignment in the interrupt status %h", when, value));
  endtask

  // Sample counter against the core cycles over a span
  task automatic check_rate(string when, longint span);
    longint first;
    longint second;
    longint first_cycle;
    longint expected;
    env.read_sample(first);
    first_cycle = env.cycle;
    env.samples(span);
    env.read_sample(second);
    expected = (env.cycle - first_cycle) / CYCLES_PER_SAMPLE;
    env.check(second - first >= expected - 2 && second - first <= expected + 2, $sformatf(
              "%s: sample counter advanced %0d in %0d cycles", when, second - first, env.cycle - first_cycle));
  endtask

  // A capture of antenna 1 holds only the zero code of an unpaired antenna
  task automatic check_silent(string when, int blocks);
    longint n;
    longint expected_first = -1;
    int nonzero = 0;
    env.raw_entries.delete();
    env.read_sample(n);
    env.arm_capture(1, 1'b0, n + 40, blocks);
    env.wait_raw(blocks, 100_000);
    env.write("RAW_CTRL", 0);
    for (int b = 0; b < blocks && b < env.raw_entries.size(); b++) begin
      automatic raw_block_t block = raw_block_t'(env.raw_entries[b].entry);
      automatic longint first = longint'({block.sample_hi, block.sample_lo});
      env.check(
          block.antenna == 1 && block.source == 0 && block.valid_bytes == RAW_PAYLOAD_BYTES &&
                (expected_first < 0 || first == expected_first),
          $sformatf(
          "%s: antenna 1 block %0d of antenna %0d source %0d bytes %0d from sample %0d",
          when,
          b,
          block.antenna,
          block.source,
          block.valid_bytes,
          first
          ));
      expected_first = first + RAW_PAYLOAD_BYTES;
      for (int k = 0; k < RAW_PAYLOAD_BYTES; k++) if (block.payload[k*8+:8] != 0) nonzero++;
    end
    env.check(nonzero == 0, $sformatf("%s: %0d samples of antenna 1 in %0d blocks", when, nonzero, blocks));
  endtask

  // Every block captured so far from antenna 0 follows the samples sent, without a gap
  function automatic void check_blocks(string when, int minimum);
    int count = env.raw_entries.size();
    int mismatches = 0;
    longint expected_first = -1;
    env.check(count >= minimum, $sformatf("%s: %0d blocks of antenna 0, %0d expected", when, count, minimum));
    for (int b = 0; b < count; b++) begin
      automatic raw_block_t block = raw_block_t'(env.raw_entries[b].entry);
      automatic longint first = longint'({block.sample_hi, block.sample_lo});
      if (block.antenna != 0 || block.valid_bytes != RAW_PAYLOAD_BYTES || (expected_first >= 0 && first != expected_first))
      begin
        env.check(1'b0, $sformatf(
                  "%s: block %0d of antenna %0d with %0d bytes from sample %0d, expected %0d",
                  when,
                  b,
                  block.antenna,
                  block.valid_bytes,
                  first,
                  expected_first
                  ));
        return;
      end
      expected_first = first + RAW_PAYLOAD_BYTES;
      for (int k = 0; k < RAW_PAYLOAD_BYTES; k++) begin
        if (block.payload[k*8+:8] != env.sent(0, first + k + env.antenna_offset[0])) mismatches++;
      end
    end
    env.check(mismatches == 0, $sformatf(
              "%s: %0d of %0d antenna 0 samples differ from those sent", when, mismatches, count * RAW_PAYLOAD_BYTES));
  endfunction

  // Time, pairing and counts after a start, with antenna 0 keeping its offset to the samples sent
  task automatic check_after_start(string when);
    longint offset;
    env.setup_rings(4096);
    env.samples(200);
    env.calibrate(0);
    offset = env.antenna_offset[0];
    check_state(when);
    check_rate(when, 2000);
    check_silent(when, 2);
    env.calibrate(0);
    env.check(env.antenna_known[0] && env.antenna_offset[0] == offset, $sformatf(
              "%s: antenna 0 offset %0d kept (%0d before)", when, env.antenna_offset[0], offset));
  endtask

  initial if (selected) begin
    automatic int order[3] = '{1, 2, 3};
    automatic logic [31:0] value;
    automatic logic [1:0] resp;
    automatic longint n;
    automatic longint start_cycle;
    automatic int reset_cycles;
    automatic int half_ms = SAMPLE_RATE_HZ / 2000;

    env.setup("top_ant1_unused", 2_500_000);
    if (NUM_ANTENNAS < 2) $fatal(1, "top_ant1_unused: this build has no antenna 1");
    env.quiet = 1'b1;

    // Shuffle the rise counts of the three starts
    for (int i = 2; i > 0; i--) begin
      automatic int j = env.random.range(0, i);
      automatic int held = order[i];
      order[i] = order[j];
      order[j] = held;
    end

    // Power-up and two more starts, each from every reset held with all clocks running
    env.samples(1);
    env.core_cycles(64);
    foreach (order[s]) begin
      automatic string when = $sformatf("start %0d, %0d rises", s, order[s]);
      if (s > 0) hold_resets();
      $display("[%0d] %s", env.cycle, when);
      release_resets(order[s]);
      check_after_start(when);
    end

    // Signal for 3 ms with a continuous capture of antenna 0
    $display("[%0d] 3 ms of signal", env.cycle);
    env.calibrate(0);
    env.raw_entries.delete();
    env.read_sample(n);
    env.arm_capture(0, 1'b0, n + 40, 0, 1'b1);
    start_cycle = env.cycle;
    repeat (6) begin
      check_rate("signal", half_ms);
      check_state("signal");
    end
    check_blocks("signal", int'((env.cycle - start_cycle) / CYCLES_PER_SAMPLE / RAW_PAYLOAD_BYTES) - 10);

    // Core reset with the capture's bursts in flight and antenna 1's clock still stopped
    reset_cycles = env.random.range(1, 40);
    $display("[%0d] core reset of %0d cycles", env.cycle, reset_cycles);
    env.u_memory.w_ready_probability = 0.5;
    env.samples(100);
    env.core_reset(reset_cycles, value, resp);
    env.check(resp == AXI_RESP_OKAY && value == BLOCK_MAGIC, $sformatf(
              "read in the first cycle after the core reset gives %h, response %0d", value, resp));
    env.u_memory.w_ready_probability = 1.0;
    env.read_sample(n);
    env.check(n < 200, $sformatf("sample counter restarted (%0d)", n));
    rises_after = 0;
    release_time = $time;
    check_after_start("after the core reset");
    check_rate("after the core reset", half_ms);
    check_state("after the core reset");
    env.check(rises_after == 0 && env.ant_clk[1] == 1'b0, $sformatf(
              "antenna 1 clock stayed stopped (%0d rises)", rises_after));
    env.finish();
  end
end
