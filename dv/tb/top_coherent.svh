// Coherent pilot integration across the secondary-code wrap

if (1) begin : top_coherent
  bit selected = kg_tb_test_pkg::picked("top_coherent");

  localparam int SIGNS = 16;
  localparam int CHANNELS[2] = '{3, 7};
  localparam int EPOCHS[2] = '{2, 10};
  localparam int DISC_TOLERANCE = 4;

  // Place the wrap later in survey, whose pull-in and sync take about 60 ms longer than in lite
  localparam int LITE_WRAP_MS = 320;
  localparam int SURVEY_WRAP_MS = 400;

  // The 100 ms channel narrows at sec 1794, two dumps after its sync at the earliest
  localparam int LAST_SYNC_SEC = SECONDARY_LEN - 8;

  int satellite;
  longint locked_at[2];
  longint sync_dump[2];
  int last_sec[2];
  longint last_dump[2];
  int epochs[2];
  longint commit_sample[2];
  longint sum_i[2];
  longint sum_q[2];
  int group_dumps[2];
  bit group_wraps[2];
  int group_last_sec[2];
  int closing_checked[2];
  int holding_checked[2];
  int wraps_checked[2];
  int previous_rate[2];
  bit too_late;

  // Angle of a vector in 2^-16 cycle, rounded and wrapped to 16 bits
  function automatic int angle_lsb(longint i, longint q);
    real turns = $atan2(real'(q), real'(i)) / KG_TWO_PI;
    return int'(longint'($floor(turns * 65536.0 + 0.5)) & 64'hFFFF);
  endfunction

  function automatic int wrapped_distance(int a, int b);
    int d = (a - b) & 16'hFFFF;
    return (d >= 32768) ? 65536 - d : d;
  endfunction

  // Add one live dump to its channel's coherent interval and check the dump
  function automatic void add_dump(int index, track_record_t record);
    longint sample = longint'({record.sample_hi, record.sample_lo});
    longint wiped_i = record.sec_chip ? -longint'(record.pilot_i) : longint'(record.pilot_i);
    longint wiped_q = record.sec_chip ? -longint'(record.pilot_q) : longint'(record.pilot_q);
    int channel = CHANNELS[index];
    int expected;
    int seen = int'(record.coherent_disc) & 16'hFFFF;
    bit closing;

    // Start a new interval on the first dump after a change of the epoch count
    if (sample > commit_sample[index] && last_dump[index] <= commit_sample[index]) group_dumps[index] = 0;
    if (group_dumps[index] == 0) begin
      sum_i[index] = 0;
      sum_q[index] = 0;
      group_wraps[index] = 1'b0;
    end else if (int'(record.sec_idx) == 0 && group_last_sec[index] == SECONDARY_LEN - 1) begin
      group_wraps[index] = 1'b1;
    end
    sum_i[index] += wiped_i;
    sum_q[index] += wiped_q;
    group_dumps[index]++;
    group_last_sec[index] = int'(record.sec_idx);
    closing = group_dumps[index] == epochs[index];

    // Check the closing dump's error against the sum, and a held filter on the other dumps
    if (closing) begin
      longint shifted_i = sum_i[index] >>> 4;
      longint shifted_q = sum_q[index] >>> 4;
      expected = (angle_lsb(shifted_i, shifted_q) + (record.flags[FLAG_POLARITY] ? 32768 : 0)) & 16'hFFFF;
      env.check(wrapped_distance(seen, expected
                ) <= DISC_TOLERANCE && (shifted_i * shifted_i + shifted_q * shifted_q) >= 1024 * 1024, $sformatf(
                "channel %0d dump at %0d closes %0d epochs to sec %0d%s: coherent_disc %0d, sum %0d %0d gives %0d",
                channel,
                sample,
                epochs[index],
                record.sec_idx,
                group_wraps[index] ? " across the wrap" : "",
                seen,
                sum_i[index],
                sum_q[index],
                expected
                ));
      closing_checked[index]++;
      if (group_wraps[index]) begin
        wraps_checked[index]++;
        $display("[%0d] channel %0d: %0d ms sum to sec %0d across the wrap, coherent_disc %0d, model %0d", env.cycle,
                 channel, 10 * epochs[index], record.sec_idx, seen, expected);
      end
      group_dumps[index] = 0;
    end else begin
      env.check(seen == 0 && record.carr_rate == previous_rate[index], $sformatf(
                "channel %0d dump %0d of %0d at %0d: coherent_disc %0d, rate %0d after %0d",
                channel,
                group_dumps[index],
                epochs[index],
                sample,
                seen,
                record.carr_rate,
                previous_rate[index]
                ));
      holding_checked[index]++;
    end
  endfunction

  // Check from the generator that the wrap still lies ahead of the narrowing after a sync
  function automatic void check_wrap_room(int index, longint sample);
    kg_truth_t truth = truth_at(satellite, 0, sample - SAMPLE_RATE_HZ / 200, 0.0);
    $display("[%0d] channel %0d: the generator is in sec %0d, %0d epochs before the wrap", env.cycle,
             CHANNELS[index], truth.secondary_index, SECONDARY_LEN - truth.secondary_index);
    if (truth.secondary_index <= LAST_SYNC_SEC) return;
    env.check(1'b0, $sformatf(
              "channel %0d synchronized in sec %0d, too late for the wrap, so run with a later +wrap_ms",
              CHANNELS[index],
              truth.secondary_index
              ));
    too_late = 1'b1;
  endfunction

  // Look at the records before the models consume them
  function automatic void scan();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      foreach (CHANNELS[c]) begin
        if (int'(record.channel) != CHANNELS[c] || record.flags[FLAG_DISCARDED]) continue;
        if (record.track_state == TRACK_LOCKED && locked_at[c] < 0) begin
          locked_at[c] = sample;
          $display("[%0d] channel %0d locked at sample %0d, sec %0d", env.cycle, CHANNELS[c], sample, record.sec_idx);
        end
        if (sync_dump[c] >= 0) add_dump(c, record);
        if (record.flags[FLAG_SEC_SYNC] && sync_dump[c] < 0) begin
          sync_dump[c] = sample;
          $display("[%0d] channel %0d synchronized by the dump at %0d, sec %0d, polarity %0d", env.cycle,
                   CHANNELS[c], sample, record.sec_idx, record.flags[FLAG_POLARITY]);
          check_wrap_room(c, sample);
        end
        previous_rate[c] = record.carr_rate;
        last_sec[c] = int'(record.sec_idx);
        last_dump[c] = sample;
      end
    end
  endfunction

  // Narrow a channel's loop and set its coherent epochs through the shadow bank and a LOOP commit
  task automatic commit_settings(int index, int count, real pll_hz, longint n);
    automatic int channel = CHANNELS[index];
    env.write("CH_LOOP_CFG0", env.loop_word(0, pll_hz, 10.0, 0.5, 32), channel);
    env.write("CH_LOOP_CFG1", env.loop_word(1, pll_hz, 10.0, 0.5, 32), channel);
    env.write("CH_LOOP_CFG2", env.loop_word(2, pll_hz, 10.0, 0.5, 32), channel);
    env.write("CH_LOCK_CFG", (count << env.shift("CH_LOCK_CFG_COHERENT_EPOCHS")) | (10 << env.shift(
              "CH_LOCK_CFG_LOCK_COUNT")) | ((30 * 256) << env.shift("CH_LOCK_CFG_CN0_LOCK_MIN")), channel);
    env.write("CMD_COMMIT", (channel << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
              "CMD_COMMIT_OP")));
    env.wait_command_taken();
    epochs[index] = count;
    commit_sample[index] = n;
    $display("[%0d] channel %0d: %0d coherent epochs at %.1f Hz from sample %0d, after the dump of sec %0d",
             env.cycle, channel, count, pll_hz, n, last_sec[index]);
  endtask

  initial
    if (selected) begin
      automatic logic [31:0] value;
      automatic longint n;
      automatic int max_ms = 0;
      automatic int wrap_ms = (SAMPLE_RATE_HZ > 20_000_000) ? SURVEY_WRAP_MS : LITE_WRAP_MS;
      automatic int elapsed_ms = 0;
      automatic kg_b1c_satellite sv;
      automatic real period_chips = real'(PRIMARY_LEN) * SECONDARY_LEN;
      automatic real wrap_s;
      automatic real phase;
      automatic bit done = 1'b0;

      if ($value$plusargs("wrap_ms=%d", wrap_ms)) $display("top_coherent: secondary code wraps at %0d ms", wrap_ms);
      if (!$value$plusargs("max_ms=%d", max_ms)) max_ms = wrap_ms + 80;
      env.setup("top_coherent", 2_000_000 + longint'(max_ms) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
      satellite = env.add_satellite(45.0);
      sv = env.generator.satellites[satellite];
      sv.doppler_hz = real'(env.random.range(-300, 300)) + 0.25;

      // Place the wrap from secondary chip 1799 to 0 at wrap_ms
      wrap_s = real'(wrap_ms) * 1.0e-3;
      phase = -(KG_CHIP_RATE_HZ * wrap_s + sv.doppler_hz * wrap_s / KG_CARRIER_PER_CHIP);
      sv.code_phase0 = phase - period_chips * $floor(phase / period_chips);

      locked_at = '{-1, -1};
      sync_dump = '{-1, -1};
      last_dump = '{-1, -1};
      epochs = '{1, 1};
      commit_sample = '{-1, -1};
      env.quiet = 1'b1;
      env.power_up();
      env.wait_codegen_ready(300_000);
      env.read("LOOP_APPLY_DELAY", value);
      env.apply_delay = int'(value[15:0]);
      env.setup_rings(4096);
      env.calibrate(0);
      env.write("LOOP_SYNC_CTRL", (1 << env.shift("LOOP_SYNC_CTRL_ENABLE")) | (SIGNS << env.shift(
                "LOOP_SYNC_CTRL_SIGNS")) | (SIGNS << env.shift("LOOP_SYNC_CTRL_THRESHOLD")) | (1 << env.shift(
                "LOOP_SYNC_CTRL_MARGIN")));

      // Start two channels on the satellite at its true phase
      env.read_sample(n);
      place_carrier(satellite, n + 500, 0.0);
      env.start_on_satellite(CHANNELS[0], satellite, 0, n + 2000);
      env.start_on_satellite(CHANNELS[1], satellite, 0, n + 2000);
      env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 100);

      // Narrow after the sync so that each wide interval holds the wrap
      while (elapsed_ms < max_ms && !done) begin
        env.samples(SAMPLE_RATE_HZ / 1000);
        elapsed_ms++;
        scan();
        env.read_sample(n);
        foreach (CHANNELS[c]) begin
          automatic
          bit
          mid_epoch = last_dump[c] >= 0 && n - last_dump[c] > 3 * SAMPLE_RATE_HZ / 1000 &&
          n - last_dump[c] < 7 * SAMPLE_RATE_HZ / 1000;
          if (sync_dump[c] < 0 || !mid_epoch || last_dump[c] <= sync_dump[c]) continue;
          if (commit_sample[c] < 0 && (EPOCHS[c] == 10 || (last_sec[c] % 2) == 0)) begin
            commit_settings(c, 2, 4.0, n);
          end else if (EPOCHS[c] == 10 && epochs[c] == 2 && last_sec[c] == SECONDARY_LEN - 6) begin
            commit_settings(c, 10, 0.5, n);
          end
        end
        done = (wraps_checked[0] > 0 && wraps_checked[1] > 0) || too_late;
        env.drain(commit_sample[1] >= 0 && epochs[1] == 10);
        if (elapsed_ms % 10 == 0) begin
          $display("[%0d] %0d ms: sec %0d and %0d, %0d and %0d intervals closed, %0d failed", env.cycle, elapsed_ms,
                   last_sec[0], last_sec[1], closing_checked[0], closing_checked[1], env.failed);
        end
      end
      foreach (CHANNELS[c]) begin
        env.check(locked_at[c] >= 0 && sync_dump[c] >= 0, $sformatf(
                  "channel %0d locked at %0d and synchronized at %0d", CHANNELS[c], locked_at[c], sync_dump[c]));
        env.check(epochs[c] == EPOCHS[c] && wraps_checked[c] > 0 && holding_checked[c] > 0, $sformatf(
                  "channel %0d: %0d ms intervals, %0d closed, %0d across the wrap, %0d held dumps",
                  CHANNELS[c],
                  10 * epochs[c],
                  closing_checked[c],
                  wraps_checked[c],
                  holding_checked[c]
                  ));
      end
      env.read("LOOP_COUNTS", value);
      env.check(value[15:0] == 0, $sformatf("loss count %0d", value[15:0]));
      $display("top_coherent: %0d ms of sample time", elapsed_ms);
      env.finish();
    end
end
