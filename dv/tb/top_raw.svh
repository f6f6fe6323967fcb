// Raw capture of both sources at the top level

if (1) begin : top_raw
  bit selected = kg_tb_test_pkg::picked("top_raw");

  // Decimator taps and threshold of the front-end specification
  localparam int SURVEY_TAPS[60] = '{
      2,
      3,
      4,
      4,
      3,
      1,
      -2,
      -7,
      -14,
      -21,
      -29,
      -38,
      -44,
      -48,
      -48,
      -43,
      -31,
      -12,
      16,
      51,
      94,
      143,
      197,
      252,
      307,
      359,
      404,
      441,
      467,
      480,
      480,
      467,
      441,
      404,
      359,
      307,
      252,
      197,
      143,
      94,
      51,
      16,
      -12,
      -31,
      -43,
      -48,
      -48,
      -44,
      -38,
      -29,
      -21,
      -14,
      -7,
      -2,
      1,
      3,
      4,
      4,
      3,
      2
  };
  localparam int LITE_TAPS[24] = '{
      2,
      3,
      -1,
      -14,
      -34,
      -48,
      -35,
      24,
      132,
      270,
      400,
      480,
      480,
      400,
      270,
      132,
      24,
      -35,
      -48,
      -34,
      -14,
      -1,
      3,
      2
  };
  localparam int TAP_COUNT = 6 * DECIMATION;
  localparam int THRESHOLD = REAL_IF_INPUT ? 1312 : 9216;

  function automatic int tap(int t);
    return REAL_IF_INPUT ? LITE_TAPS[t] : SURVEY_TAPS[t];
  endfunction

  function automatic logic [1:0] quantize(longint y);
    if (y >= THRESHOLD) return 2'b01;
    if (y >= 0) return 2'b00;
    if (y >= -THRESHOLD) return 2'b11;
    return 2'b10;
  endfunction

  // Expected decimated code {I, Q} at sample n
  function automatic logic [3:0] decimated(int antenna, longint n);
    longint sum_i = 0;
    longint sum_q = 0;
    for (int t = 0; t < TAP_COUNT; t++) begin
      longint m = n - t;
      int x_i;
      int x_q;
      if (m < 0) continue;
      kg_tap_model::decode(env.sent(antenna, m + env.antenna_offset[antenna]), m, x_i, x_q);
      sum_i += longint'(tap(t)) * x_i;
      sum_q += longint'(tap(t)) * x_q;
    end
    return {quantize(sum_i), quantize(sum_q)};
  endfunction

  // Compare every sample of the captured blocks with what was sent
  task automatic check_blocks(int antenna, bit source_decimated, int count);
    int bits = source_decimated ? 4 : (REAL_IF_INPUT ? 2 : 8);
    int per_block = 384 / bits;
    int mismatches = 0;
    longint expected_first = -1;
    for (int b = 0; b < count && b < env.raw_entries.size(); b++) begin
      automatic raw_block_t block = raw_block_t'(env.raw_entries[b].entry);
      automatic longint first = longint'({block.sample_hi, block.sample_lo});
      automatic int step = source_decimated ? DECIMATION : 1;
      env.check(
          int'(block.antenna) == antenna && block.source == 8'(source_decimated) && block.valid_bytes == 48 &&
                block.reserved_w3 == 0 && (expected_first < 0 || first == expected_first),
          $sformatf(
          "block %0d of antenna %0d source %0d: antenna %0d source %0d bytes %0d first sample %0d",
          b,
          antenna,
          source_decimated,
          block.antenna,
          block.source,
          block.valid_bytes,
          first
          ));
      if (source_decimated) env.check(first % DECIMATION == DECIMATION - 1, $sformatf("decimated sample %0d", first));
      expected_first = first + longint'(per_block * step);
      for (int k = 0; k < per_block; k++) begin
        automatic longint n = first + longint'(k * step);
        automatic logic [7:0] seen = 8'(block.payload[k*bits+:8] & ((1 << bits) - 1));
        automatic
        logic [7:0]
        expected = source_decimated ? 8'(decimated(
            antenna, n
        )) : env.sent(
            antenna, n + env.antenna_offset[antenna]
        );
        if (seen != expected) begin
          mismatches++;
          if (mismatches < 5)
            $error(
                "top_raw: antenna %0d source %0d sample %0d is %h, sent %h",
                antenna,
                source_decimated,
                n,
                seen,
                expected
            );
        end
      end
    end
    env.check(mismatches == 0, $sformatf(
              "antenna %0d source %0d: %0d blocks, %0d samples differ", antenna, source_decimated, count, mismatches));
  endtask

  initial if (selected) begin
    automatic longint n;
    automatic logic [31:0] value;

    env.setup("top_raw", 3_000_000);
    void'(env.add_satellite(45.0));
    void'(env.add_satellite(50.0));
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.setup_rings(4096);

    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      // FIFO output samples
      env.calibrate(antenna);
      if (!env.antenna_known[antenna]) continue;
      check_blocks(antenna, 1'b0, 2);
      env.read("RAW_BLOCKS", value);
      env.check(value == 2, $sformatf("raw capture counted %0d blocks", value));

      // Decimated samples
      env.raw_entries.delete();
      env.read_sample(n);
      env.arm_capture(antenna, 1'b1, n + 200, 3);
      env.wait_raw(3, 600_000);
      env.write("RAW_CTRL", 0);
      check_blocks(antenna, 1'b1, 3);

      // Continuous capture ended by the host with a partial block
      env.raw_entries.delete();
      env.read_sample(n);
      env.arm_capture(antenna, 1'b0, n + 20, 0, 1'b1);
      env.samples(REAL_IF_INPUT ? 192 + 50 : 48 + 20);
      env.write("RAW_CTRL", 0);
      env.core_cycles(2000);
      env.check(env.raw_entries.size() >= 2, $sformatf("continuous capture gave %0d blocks", env.raw_entries.size()));
      if (env.raw_entries.size() >= 2) begin
        automatic raw_block_t last = raw_block_t'(env.raw_entries[env.raw_entries.size()-1].entry);
        automatic int bits = REAL_IF_INPUT ? 2 : 8;
        // Count only the samples the bytes prove, because a partial byte's unused bits read as code 0
        automatic int count = last.valid_bytes == 0 ? 0 : (int'(last.valid_bytes) - 1) * 8 / bits + 1;
        automatic int mismatches = 0;
        automatic longint first = longint'({last.sample_hi, last.sample_lo});
        check_blocks(antenna, 1'b0, env.raw_entries.size() - 1);
        env.check(last.valid_bytes > 0 && last.valid_bytes <= 48, $sformatf(
                  "last block holds %0d bytes", last.valid_bytes));
        for (int k = 0; k < count; k++) begin
          if (8'(last.payload[k*bits+:8] & ((1 << bits) - 1)) != env.sent(
                  antenna, first + k + env.antenna_offset[antenna]
              ))
            mismatches++;
        end
        env.check(mismatches == 0 && (last.payload >> (int'(last.valid_bytes) * 8)) == 0, $sformatf(
                  "last block: %0d of %0d samples differ, unused bits zero", mismatches, count));
      end
      $display("[%0d] antenna %0d captures checked", env.cycle, antenna);
    end
    // Gain loop against the quantizer's gain response
    begin
      automatic int level = REAL_IF_INPUT ? 3 : 9;
      automatic int target = REAL_IF_INPUT ? 600 : 100;
      automatic logic [31:0] gain;
      automatic logic [31:0] high;
      env.write("FE_AGC", (10 << 0) | (level << 8) | (target << 16), 0);
      env.write("FE_CTRL", 1 << 9, 0);
      env.samples(SAMPLE_RATE_HZ / 500);
      env.read("FE_GAIN", gain, 0);
      env.read("FE_AGC_HIGH", high, 0);
      env.check(env.ant_gain[0] == gain[5:0], $sformatf(
                "gain output %0d matches the status %0d", env.ant_gain[0], gain[5:0]));
      env.check(gain[5:0] != 32 && high > target / 2 && high < target * 3 / 2, $sformatf(
                "gain loop settled at code %0d with %0d of 1024 samples high (target %0d)", gain[5:0], high, target));
    end
    // Error response halts the raw ring, and a restart clears it
    begin
      automatic logic [31:0] status;
      env.raw_entries.delete();
      env.u_memory.error_at_burst = int'(env.u_memory.burst_count) + 1;
      env.read_sample(n);
      env.arm_capture(0, 1'b0, n + 20, 4);
      env.samples(REAL_IF_INPUT ? 4 * 192 + 100 : 4 * 48 + 100);
      env.core_cycles(2000);
      env.write("RAW_CTRL", 0);
      env.read("RING_STATUS", status, RING_RAW);
      env.check(status[env.shift("RING_STATUS_HALTED")] && status[18:17] == AXI_RESP_SLVERR && status[15:0] >= 2,
                $sformatf("raw ring halted by the error response, status %h", status));
      env.read("IRQ_STATUS", status);
      env.check(status[IRQ_DMA_ERROR], $sformatf("DMA error interrupt status %h", status));
      env.u_memory.error_at_burst = -1;
      env.write("RING_CTRL", 0, RING_RAW);
      env.write("RING_READ_INDEX", 0, RING_RAW);
      env.ring_next_index[RING_RAW] = 0;
      env.ring_next_seq[RING_RAW]   = 0;
      env.write("RING_CTRL", 1 << env.shift("RING_CTRL_ENABLE"), RING_RAW);
      env.calibrate(0);
      check_blocks(0, 1'b0, 2);
      env.read("RING_STATUS", status, RING_RAW);
      env.check(status == 0, $sformatf("raw ring status %h after the restart", status));
    end
    env.finish();
  end
end
