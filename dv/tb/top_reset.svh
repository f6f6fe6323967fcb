// Resets of each clock domain under traffic

if (1) begin : top_reset
  bit selected = kg_tb_test_pkg::picked("top_reset");

  int satellite;

  // Collect the samples of a raw capture as (n, code) pairs
  task automatic captured(output longint numbers[$], output logic [7:0] codes[$]);
    int bits = REAL_IF_INPUT ? 2 : 8;
    numbers.delete();
    codes.delete();
    foreach (env.raw_entries[b]) begin
      automatic raw_block_t block = raw_block_t'(env.raw_entries[b].entry);
      automatic longint first = longint'({block.sample_hi, block.sample_lo});
      automatic int count = int'(block.valid_bytes) * 8 / bits;
      // Count only the samples a partial block's bytes prove, because its unused bits read as code 0
      if (block.valid_bytes < RAW_PAYLOAD_BYTES) count = (int'(block.valid_bytes) - 1) * 8 / bits + 1;
      for (int k = 0; k < count; k++) begin
        numbers.push_back(first + k);
        codes.push_back(8'(block.payload[k*bits+:8] & ((1 << bits) - 1)));
      end
    end
  endtask

  // Samples before the reset follow the old offset, those after it a new one that starts after the release
  task automatic check_across(int antenna, longint old_offset, longint first_after, bit zeros_between);
    longint numbers[$];
    logic [7:0] codes[$];
    longint new_offset = -1;
    int last_old = -1;
    int first_new;
    int tail;
    captured(numbers, codes);
    env.check(numbers.size() > 200, $sformatf(
              "antenna %0d capture across the reset holds %0d samples", antenna, numbers.size()));
    if (numbers.size() <= 200) return;
    for (int i = 1; i < numbers.size(); i++) begin
      if (numbers[i] != numbers[i-1] + 1) begin
        env.check(1'b0, $sformatf("capture skips from sample %0d to %0d", numbers[i-1], numbers[i]));
        break;
      end
    end

    // Learn the new offset from the last 64 samples
    tail = numbers.size() - 64;
    for (longint k = env.edges(antenna) - 64; k > first_after - 2 * CYCLES_PER_SAMPLE && new_offset < 0; k--) begin
      automatic bit match = 1'b1;
      for (int j = 0; j < 64 && match; j++) if (env.sent(antenna, k + j) !== codes[tail+j]) match = 1'b0;
      if (match) new_offset = k - numbers[tail];
    end
    env.check(new_offset >= 0, $sformatf("antenna %0d samples after the reset found among those sent", antenna));
    if (new_offset < 0) return;

    // Find the last sample that follows the old offset and the first that follows the new one
    while (last_old + 1 < numbers.size() && env.sent(
        antenna, numbers[last_old+1] + old_offset
    ) === codes[last_old+1])
      last_old++;
    first_new = numbers.size() - 1;
    while (first_new > 0 && env.sent(antenna, numbers[first_new-1] + new_offset) === codes[first_new-1]) first_new--;
    for (int i = last_old + 1; i < first_new; i++) begin
      if (!zeros_between || codes[i] != 0) begin
        env.check(1'b0, $sformatf(
                  "antenna %0d sample %0d (%h) belongs to neither side of the reset", antenna, numbers[i], codes[i]));
        break;
      end
    end
    env.check(numbers[first_new] + new_offset >= first_after, $sformatf(
              "antenna %0d: first sample after the reset was taken at %0d, release allows %0d on",
              antenna,
              numbers[first_new] + new_offset,
              first_after
              ));
    env.antenna_offset[antenna] = new_offset;
    env.antenna_known[antenna]  = 1'b1;
    $display("[%0d] antenna %0d: old offset %0d up to n = %0d, new offset %0d from n = %0d", env.cycle, antenna,
             old_offset, numbers[last_old>0?last_old : 0], new_offset, numbers[first_new]);
  endtask

  task automatic run_and_check(int quarters, bit taps);
    repeat (quarters) begin
      env.samples(SAMPLE_RATE_HZ / 4000);
      env.drain(taps);
    end
    $display("[%0d] %0d tracking and %0d measurement records checked, %0d failed", env.cycle, env.track_checked,
             env.meas_checked, env.failed);
  endtask

  task automatic start_traffic();
    longint n;
    logic [31:0] value;
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    if (NUM_ANTENNAS > 1) env.calibrate(1);
    env.read_sample(n);
    env.taps_valid_from = n;
    env.start_on_satellite(0, satellite, 0, n + 1000);
    env.enable_measurements(n + 1200, 97);
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic logic [1:0] resp;
    automatic longint first_after;
    automatic longint old_offset;
    automatic longint n;
    automatic longint later;

    env.setup("top_reset", 6_000_000);
    satellite = env.add_satellite(45.0);
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    start_traffic();
    run_and_check(2, 1'b1);

    // Antenna 0 alone, with a capture running across it
    $display("[%0d] antenna 0 reset", env.cycle);
    env.raw_entries.delete();
    env.read_sample(n);
    env.arm_capture(0, 1'b0, n + 10, 0, 1'b1);
    env.samples(200);
    old_offset = env.antenna_offset[0];
    env.antenna_reset(0, 30, first_after);
    env.read("FE_REALIGN", value, 0);
    env.check(value == 0, $sformatf("register read right after the antenna 0 reset, realign count %0d", value));
    env.samples(400);
    env.write("RAW_CTRL", 0);
    env.core_cycles(3000);
    check_across(0, old_offset, first_after, 1'b0);
    env.read("FE_REALIGN", value, 0);
    env.check(value == 1, $sformatf("antenna 0 realign count %0d after its reset", value));
    if (NUM_ANTENNAS > 1) begin
      env.read("FE_REALIGN", value, 1);
      env.check(value == 1, $sformatf("antenna 1 realign count %0d after the antenna 0 reset", value));
      env.calibrate(1);
    end
    env.read("IRQ_STATUS", value);
    env.check(value[IRQ_REALIGN], $sformatf("realignment interrupt status %h", value));
    env.read_sample(n);
    env.taps_valid_from = n;
    run_and_check(2, 1'b0);

    // Antenna 1 alone; time keeps running
    if (NUM_ANTENNAS > 1) begin
      $display("[%0d] antenna 1 reset", env.cycle);
      env.raw_entries.delete();
      env.read_sample(n);
      env.arm_capture(1, 1'b0, n + 10, 0, 1'b1);
      env.samples(200);
      old_offset = env.antenna_offset[1];
      env.antenna_reset(1, 30, first_after);
      env.read_sample(n);
      env.samples(400);
      env.read_sample(later);
      env.check(later - n > 350, $sformatf("time ran %0d samples while antenna 1 recovered", later - n));
      env.write("RAW_CTRL", 0);
      env.core_cycles(3000);
      check_across(1, old_offset, first_after, 1'b1);
      env.read("FE_REALIGN", value, 1);
      env.check(value == 2, $sformatf("antenna 1 realign count %0d after its own reset", value));
      env.read("FE_REALIGN", value, 0);
      env.check(value == 1, $sformatf("antenna 0 realign count %0d after the antenna 1 reset", value));
      env.read_sample(n);
      env.taps_valid_from = n;
      run_and_check(2, 1'b1);
    end

    // One-cycle core reset in mid-traffic with a register read outstanding
    $display("[%0d] one-cycle core reset", env.cycle);
    fork
      begin
        logic [31:0] ignored;
        logic [ 1:0] ignored_resp;
        env.u_host.read_addr(kg_reg_offset("SAMPLE_LO", 0), ignored, ignored_resp);
      end
    join_none
    env.core_cycles(1);
    first_after = env.edges(0) + 1;
    env.core_reset(1, value, resp);
    env.check(resp == AXI_RESP_OKAY && value == BLOCK_MAGIC, $sformatf(
              "read in the first cycle after the core reset gives %h", value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(value == 0, $sformatf("no active channel after the core reset (%h)", value));
    env.read("RING_WRITE_INDEX", value, RING_MEAS);
    env.check(value == 0, $sformatf("ring write index %0d after the core reset", value));
    env.read("FE_REALIGN", value, 0);
    env.check(value == 0, $sformatf("core reset reports no realignment (%0d)", value));
    env.read_sample(n);
    env.check(n < 200, $sformatf("sample counter restarted (%0d)", n));
    env.wait_codegen_ready(300_000);
    start_traffic();
    env.check(
        env.antenna_offset[0] >= first_after, $sformatf(
        "sample n = 0 after the core reset was taken at %0d, release allows %0d on", env.antenna_offset[0], first_after
        ));
    run_and_check(3, 1'b1);

    // Longer core reset while bursts are in flight, with a write right after
    $display("[%0d] core reset of 40 cycles", env.cycle);
    env.u_memory.w_ready_probability = 0.5;
    env.core_reset(40, value, resp);
    env.check(resp == AXI_RESP_OKAY && value == BLOCK_MAGIC, $sformatf(
              "read in the first cycle after the second core reset gives %h", value));
    env.u_memory.w_ready_probability = 1.0;
    env.wait_codegen_ready(300_000);
    start_traffic();
    run_and_check(3, 1'b1);
    env.check(env.meas_count[0] > 10 && env.track_count[0] > 0, $sformatf(
              "channel 0 gave %0d measurement and %0d tracking records", env.meas_count[0], env.track_count[0]));
    env.finish();
  end
end
