// Noise alone with every unit in auto: nothing engages and both outputs are the blanker's samples

if (1) begin : top_notch_noise
  bit selected = kg_tb_test_pkg::picked("top_notch_noise") || kg_tb_test_pkg::picked("top_notch_noise_long");

  localparam int SHORT_MS = 3;
  localparam int LONG_MS = 100;
  localparam int CAPTURE_BLOCKS = 3;

  // Decimator taps of the front-end specification
  localparam int SURVEY_TAPS[60] = '{
      2, 3, 4, 4, 3, 1, -2, -7, -14, -21, -29, -38, -44, -48, -48, -43, -31, -12, 16, 51,
      94, 143, 197, 252, 307, 359, 404, 441, 467, 480, 480, 467, 441, 404, 359, 307, 252, 197, 143, 94,
      51, 16, -12, -31, -43, -48, -48, -44, -38, -29, -21, -14, -7, -2, 1, 3, 4, 4, 3, 2
  };
  localparam int LITE_TAPS[24] = '{
      2, 3, -1, -14, -34, -48, -35, 24, 132, 270, 400, 480, 480, 400, 270, 132, 24, -35, -48, -34, -14, -1, 3, 2
  };
  localparam int THRESHOLD = REAL_IF_INPUT ? 1312 : 9216;

  function automatic logic [1:0] quantize(longint y);
    if (y >= THRESHOLD) return 2'b01;
    if (y >= 0) return 2'b00;
    if (y >= -THRESHOLD) return 2'b11;
    return 2'b10;
  endfunction

  // Decimated code {I, Q} at sample n from the samples sent, as with the notch absent
  function automatic logic [3:0] decimated(int antenna, longint n);
    longint sum_i = 0;
    longint sum_q = 0;
    for (int t = 0; t < 6 * DECIMATION; t++) begin
      int x_i;
      int x_q;
      int h = REAL_IF_INPUT ? LITE_TAPS[t] : SURVEY_TAPS[t];
      if (n - t < 0) continue;
      kg_tap_model::decode(env.sent(antenna, n - t + env.antenna_offset[antenna]), n - t, x_i, x_q);
      sum_i += longint'(h * x_i);
      sum_q += longint'(h * x_q);
    end
    return {quantize(sum_i), quantize(sum_q)};
  endfunction

  // Capture decimated blocks of an antenna and compare every sample
  task automatic compare_decimated(int antenna);
    longint n;
    int mismatches = 0;
    int compared = 0;
    env.raw_entries.delete();
    env.read_sample(n);
    env.arm_capture(antenna, 1'b1, n + 200, CAPTURE_BLOCKS);
    env.wait_raw(CAPTURE_BLOCKS, 2_000_000);
    env.write("RAW_CTRL", 0);
    foreach (env.raw_entries[b]) begin
      automatic raw_block_t block = raw_block_t'(env.raw_entries[b].entry);
      automatic longint first = longint'({block.sample_hi, block.sample_lo});
      for (int k = 0; k < 96; k++) begin
        automatic longint sample = first + longint'(k * DECIMATION);
        automatic logic [3:0] seen = block.payload[k*4+:4];
        automatic logic [3:0] expected = decimated(antenna, sample);
        compared++;
        if (seen != expected) begin
          mismatches++;
          if (mismatches <= 4)
            $display("[%0d] antenna %0d decimated sample %0d is %h, %h without the notch", env.cycle, antenna,
                     sample, seen, expected);
        end
      end
    end
    env.check(compared >= 96 * CAPTURE_BLOCKS && mismatches == 0, $sformatf(
              "antenna %0d: %0d decimated samples, %0d differ from the output without the notch", antenna, compared,
              mismatches));
  endtask

  initial if (selected) begin
    automatic bit long_run = kg_tb_test_pkg::picked("top_notch_noise_long");
    automatic int run_ms = long_run ? LONG_MS : SHORT_MS;
    automatic int satellites[$];
    automatic notch_unit_t unit;
    automatic bit flag;
    automatic int gain;
    automatic int clips;

    notch_bring_up(kg_tb_test_pkg::test_name(), 64'd10_000_000 + longint'(run_ms) * NOTCH_MS * CYCLES_PER_SAMPLE * 2);
    for (int s = 0; s < 2; s++) satellites.push_back(env.add_satellite(45.0));
    for (int a = 0; a < NUM_ANTENNAS; a++) notch_all_units(a, NOTCH_AUTO);
    notch_start(0, satellites, 0);
    if (NUM_ANTENNAS > 1) begin
      automatic int other[$];
      other.push_back(env.add_satellite(45.0));
      notch_start(8, other, 1);
    end

    // Slot samples through every tap of every dump, decimated samples through raw captures
    for (int ms = 0; ms < run_ms; ms += 10) begin
      notch_run((run_ms - ms < 10) ? run_ms - ms : 10, 1'b1, "noise");
      for (int a = 0; a < NUM_ANTENNAS; a++) compare_decimated(a);
    end
    env.check(env.taps_checked > 0, $sformatf("%0d dumps' taps checked, %0d left unchecked", env.taps_checked,
                                              env.taps_unchecked));
    env.check(notch_events.size() == 0, $sformatf("%0d notch events on noise alone", notch_events.size()));
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int u = 0; u < NOTCH_UNITS; u++) begin
        notch_read_unit(a, u, unit);
        $display("[%0d] antenna %0d unit %0d: zero radius %.4f at %.1f kHz, engage count %0d", env.cycle, a, u,
                 unit.radius, unit.frequency_hz / 1000.0, unit.engage_count);
        env.check(!unit.notching && unit.engage_count == 0 && unit.clip_count == 0 && !unit.xf_limit, $sformatf(
                  "antenna %0d unit %0d: notching %0d, engage count %0d, clip count %0d, xf limit %0d", a, u,
                  unit.notching, unit.engage_count, unit.clip_count, unit.xf_limit));
      end
      notch_read_output(a, flag, gain, clips);
      env.check(!flag && clips == 0, $sformatf("antenna %0d: flag %0d, requantizer clip count %0d", a, flag, clips));
    end
    env.finish();
  end
end
