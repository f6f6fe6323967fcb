// Reacquisition retries in a lasting outage

if (1) begin : top_reacq_retries
  bit selected = kg_tb_test_pkg::picked("top_reacq_retries");

  localparam int CHANNELS = 3;
  localparam int LOCK_COUNT = 2;
  localparam int COARSE_BINS = 1;
  localparam int SNAPSHOTS = 1;
  localparam int RETRIES = 2;
  localparam int LOCK_MS = 200;
  localparam int LOSS_MS = 150;
  localparam int SEARCH_MS = 150;
  localparam int SETTLE_MS = 50;
  localparam int STEPS_PER_MS = 10;
  localparam int SAMPLES_PER_MS = SAMPLE_RATE_HZ / 1000;
  localparam int PASS_SAMPLES = 40_920 / CYCLES_PER_SAMPLE;
  localparam int NARROW_PASSES = 3 * COARSE_BINS * SNAPSHOTS;
  localparam longint CAPTURE_SAMPLES = longint'(80 * SNAPSHOTS) * PASS_SAMPLES;

  // Channel 0 uses every retry, channel 1 is stopped and channel 2 released after its first fail
  localparam int EXHAUST_CHANNEL = 0;
  localparam int STOP_CHANNEL = 1;
  localparam int RELEASE_CHANNEL = 2;

  int satellites[CHANNELS];
  int first_records[CHANNELS];
  bit aligned[CHANNELS];
  bit locked[CHANNELS];
  longint loss_sample[CHANNELS];
  bit lost[CHANNELS];
  int results_seen[CHANNELS];
  longint windows[CHANNELS][$];
  bit released_event[CHANNELS];
  bit ended[CHANNELS];
  bit end_due[CHANNELS];
  int late_results[CHANNELS];
  bit signals_on = 1'b1;

  // Turn each satellite's carrier onto its channel's replica from the second prompt, modulo half a cycle
  function automatic void align_carriers();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      automatic real angle;
      if (c >= CHANNELS || aligned[c] || record.flags[FLAG_DISCARDED] || int'(record.gen) != env.expected_gen[c])
        continue;
      first_records[c]++;
      if (first_records[c] < 2) continue;
      angle = $atan2(real'(record.pilot_q), real'(record.pilot_i)) / KG_TWO_PI;
      while (angle > 0.25) angle -= 0.5;
      while (angle <= -0.25) angle += 0.5;
      env.generator.satellites[satellites[c]].carrier_phase0 -= angle;
      aligned[c] = 1'b1;
    end
  endfunction

  function automatic int count_locked();
    int count = 0;
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (record.channel >= CHANNELS || record.flags[FLAG_DISCARDED] ||
          int'(record.gen) != env.expected_gen[record.channel])
        continue;
      if (record.track_state == TRACK_LOCKED) locked[record.channel] = 1'b1;
    end
    foreach (locked[c]) count += locked[c];
    return count;
  endfunction

  // Note the dump that declared each channel's loss of lock
  function automatic void watch_losses();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || loss_sample[c] >= 0) continue;
      if (int'(record.gen) != env.expected_gen[c] || record.track_state != TRACK_LOST) continue;
      loss_sample[c] = longint'({record.sample_hi, record.sample_lo});
      $display("[%0d] channel %0d lost lock on the dump at sample %0d", env.cycle, c, loss_sample[c]);
    end
  endfunction

  // Take every event in the window and follow each channel through its searches
  task automatic take_events();
    logic [31:0] value;
    search_event_t event_seen;
    longint n;
    forever begin
      env.read("MGR_EVENTS", value);
      if (!value[env.shift("MGR_EVENTS_VALID")]) break;
      read_event(event_seen);
      pop_event();
      env.read_sample(n);
      $display("[%0d] sample %0d: event %s channel %0d gen %0d reacq %0d pass %0d n0 %0d", env.cycle, n,
               event_names[event_seen.kind%5], event_seen.channel, event_seen.gen, event_seen.reacq, event_seen.pass,
               event_seen.n0);
      if (event_seen.channel >= CHANNELS) begin
        env.check(1'b0, $sformatf("event for channel %0d", event_seen.channel));
        continue;
      end
      case (event_seen.kind)
        EVENT_LOST: begin
          env.check(!signals_on && !lost[event_seen.channel], $sformatf(
                    "channel %0d loses lock once, with the signals off", event_seen.channel));
          lost[event_seen.channel] = 1'b1;
        end
        EVENT_RESULT: take_result(event_seen);
        EVENT_RELEASED: begin
          env.check(event_seen.channel == EXHAUST_CHANNEL && results_seen[EXHAUST_CHANNEL] == RETRIES + 1 &&
                    !released_event[event_seen.channel], $sformatf(
                    "channel %0d released once, after %0d failed searches (expected channel %0d after %0d)",
                    event_seen.channel, results_seen[event_seen.channel], EXHAUST_CHANNEL, RETRIES + 1));
          watch_losses();
          env.drain(1'b0);
          released_event[event_seen.channel] = 1'b1;
          ended[event_seen.channel] = 1'b1;
          env.expected_gen[event_seen.channel] = event_seen.gen;
        end
        default: env.check(1'b0, $sformatf("unexpected event %s", event_names[event_seen.kind%5]));
      endcase
    end
  endtask

  // Check one result against the retry rules
  function automatic void take_result(search_event_t result);
    int c = result.channel;
    env.check(result.reacq && result.tag == c && lost[c] && !result.pass, $sformatf(
              "channel %0d: failed reacquisition result after its loss (reacq %0d tag %0d pass %0d)", c, result.reacq,
              result.tag, result.pass));
    if (ended[c]) begin
      late_results[c]++;
      env.check(1'b0, $sformatf("channel %0d searched again after its retries ended", c));
      return;
    end
    if (windows[c].size() > 0) begin
      env.check(result.n0 - windows[c][$] >= CAPTURE_SAMPLES, $sformatf(
                "channel %0d retried on the window at %0d, a capture or more after the failed one at %0d", c,
                result.n0, windows[c][$]));
    end
    windows[c].push_back(result.n0);
    results_seen[c]++;
    if (c != EXHAUST_CHANNEL && results_seen[c] == 1) end_due[c] = 1'b1;
  endfunction

  // Commit STOP or RELEASE, then move the model to the new generation once older records are out
  task automatic end_retries(int channel, string op);
    logic [31:0] value;
    env.drain(1'b0);
    env.write("CMD_COMMIT", (channel << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command(op) << env.shift(
              "CMD_COMMIT_OP")));
    env.wait_command_taken();
    env.read("MGR_REACQ_LO", value);
    env.check(!value[channel], $sformatf("%s of channel %0d after its first fail clears its request, MGR_REACQ_LO %h",
                                         op, channel, value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(!value[channel], $sformatf("channel %0d inactive after the %s, MGR_ACTIVE_LO %h", channel, op, value));
    env.samples(SAMPLES_PER_MS);
    watch_losses();
    env.drain(1'b0);
    env.expected_gen[channel] = (env.expected_gen[channel] + 1) % 256;
    ended[channel] = 1'b1;
    $display("[%0d] channel %0d: %s committed after its first fail, generation %0d", env.cycle, channel, op,
             env.expected_gen[channel]);
  endtask

  // Run one millisecond with the event window read ten times
  task automatic run_ms();
    for (int step = 0; step < STEPS_PER_MS; step++) begin
      env.samples(SAMPLES_PER_MS / STEPS_PER_MS);
      watch_losses();
      take_events();
      if (end_due[STOP_CHANNEL]) begin
        end_due[STOP_CHANNEL] = 1'b0;
        end_retries(STOP_CHANNEL, "STOP");
      end
      if (end_due[RELEASE_CHANNEL]) begin
        end_due[RELEASE_CHANNEL] = 1'b0;
        end_retries(RELEASE_CHANNEL, "RELEASE");
      end
    end
    watch_losses();
    env.drain(1'b0);
  endtask

  // Remove every satellite's signal from the next sample the antenna draws
  function automatic longint remove_signals();
    foreach (env.generator.satellites[s]) env.generator.satellites[s].amplitude = 0.0;
    signals_on = 1'b0;
    return env.edges(0) + 1 - env.antenna_offset[0];
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic longint outage_first;
    automatic int elapsed_ms = 0;
    automatic int done;
    automatic int searches;

    env.setup("top_reacq_retries", 2_000_000 + longint'(LOCK_MS + LOSS_MS + SEARCH_MS + SETTLE_MS) * SAMPLES_PER_MS *
              CYCLES_PER_SAMPLE);
    foreach (satellites[c]) begin
      satellites[c] = env.add_satellite(45.0);
      loss_sample[c] = -1;
    end
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    setup_handoff(1'b1, LOCK_COUNT);
    env.write("REACQ_SEARCH", (COARSE_BINS << env.shift("REACQ_SEARCH_COARSE_BINS")) | (SNAPSHOTS << env.shift(
              "REACQ_SEARCH_NONCOH_COUNT")) | (RETRIES << env.shift("REACQ_SEARCH_RETRIES")));
    env.write("REACQ_THRESHOLDS", ((20 * 256) << env.shift("REACQ_THRESHOLDS_T1")) | ((2 * 256) << env.shift(
              "REACQ_THRESHOLDS_T2")));
    env.write("ACQ_CTRL", 1);

    // Start every channel on its satellite with reacquisition set
    env.read_sample(n);
    foreach (satellites[c]) begin
      automatic kg_b1c_satellite sv = env.generator.satellites[satellites[c]];
      automatic kg_truth_t truth = env.generator.truth(satellites[c], 0, n + 2000 + env.antenna_offset[0]);
      env.start_channel(c, 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                        truth.secondary_index, int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)),
                        sv.data_w, sv.data_p, sv.pilot_w, sv.pilot_p, sv.secondary_w, sv.secondary_p, 32, 32,
                        LOCK_COUNT);
      env.write("CH_LOCK_CFG", (LOCK_COUNT << env.shift("CH_LOCK_CFG_LOCK_COUNT")) | (1 << env.shift(
                "CH_LOCK_CFG_REACQUIRE")) | ((30 * 256) << env.shift("CH_LOCK_CFG_CN0_LOCK_MIN")), c);
      env.write("CMD_COMMIT", (c << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
                "CMD_COMMIT_OP")));
      env.wait_command_taken();
    end
    env.read_sample(n);
    env.enable_measurements(n + 1000, SAMPLES_PER_MS);

    // Lock every channel
    while (elapsed_ms < LOCK_MS && count_locked() < CHANNELS) begin
      env.samples(SAMPLES_PER_MS);
      elapsed_ms++;
      align_carriers();
      void'(count_locked());
      env.drain(1'b0);
      if (elapsed_ms % 10 == 0) $display("[%0d] %0d ms: %0d of %0d channels locked", env.cycle, elapsed_ms,
                                         count_locked(), CHANNELS);
    end
    env.check(count_locked() == CHANNELS, $sformatf("%0d of %0d channels locked within %0d ms", count_locked(),
                                                    CHANNELS, elapsed_ms));
    env.write("ACQ_CLEAR", 1);

    // Remove every signal for the rest of the test
    outage_first = remove_signals();
    $display("[%0d] signals off from sample %0d, %0d retries", env.cycle, outage_first, RETRIES);
    for (int ms = 0; ms < LOSS_MS; ms++) begin
      done = 0;
      foreach (lost[c]) done += lost[c] && loss_sample[c] >= 0;
      if (done == CHANNELS) break;
      run_ms();
      if (ms % 10 == 9) $display("[%0d] %0d ms into the outage: %0d of %0d channels lost", env.cycle, ms + 1, done,
                                 CHANNELS);
    end
    foreach (satellites[c]) begin
      env.check(lost[c] && loss_sample[c] >= outage_first, $sformatf(
                "channel %0d lost lock in the outage: event %0d, record at %0d", c, lost[c], loss_sample[c]));
    end

    // Wait for the release after the last retry and for both host commands
    for (int ms = 0; ms < SEARCH_MS; ms++) begin
      done = 0;
      foreach (ended[c]) done += ended[c];
      if (done == CHANNELS) break;
      run_ms();
      if (ms % 10 == 9) $display("[%0d] %0d ms after the losses: %0d of %0d channels ended", env.cycle, ms + 1, done,
                                 CHANNELS);
    end

    // Give a stopped or released channel's retry time to show up
    for (int ms = 0; ms < SETTLE_MS; ms++) run_ms();

    // Searches and releases against the retry rules
    foreach (satellites[c]) begin
      automatic int expected = (c == EXHAUST_CHANNEL) ? RETRIES + 1 : 1;
      $display("channel %0d lost at %0d, %0d searches, released %0d", c, loss_sample[c], results_seen[c],
               released_event[c]);
      env.check(ended[c] && results_seen[c] == expected && late_results[c] == 0, $sformatf(
                "channel %0d: %0d searches before its retries ended, expected %0d, %0d after", c, results_seen[c],
                expected, late_results[c]));
      env.check(released_event[c] == (c == EXHAUST_CHANNEL), $sformatf("channel %0d: RELEASED event %0d", c,
                                                                 released_event[c]));
    end
    env.read("MGR_ACTIVE_LO", value);
    env.check(value[CHANNELS-1:0] == 0, $sformatf("no channel active at the end, MGR_ACTIVE_LO %h", value));

    // Every channel lost before a window and still searching is searched on it
    foreach (windows[c]) begin
      for (int i = 0; i < windows[c].size(); i++) begin
        foreach (satellites[d]) begin
          automatic bit shared = 1'b0;
          if (loss_sample[d] < 0 || loss_sample[d] >= windows[c][i] || windows[d].size() == 0) continue;
          if (windows[d][$] < windows[c][i]) continue;
          for (int j = 0; j < windows[d].size(); j++) shared |= windows[d][j] == windows[c][i];
          env.check(shared, $sformatf("channel %0d, lost at %0d, searched on the window at %0d of channel %0d", d,
                                      loss_sample[d], windows[c][i], c));
        end
      end
    end

    // Narrow searches only, one job per result
    searches = 0;
    foreach (results_seen[c]) searches += results_seen[c] + late_results[c];
    env.read("ACQ_PASSES", value);
    env.check(int'(value) == searches * NARROW_PASSES, $sformatf("%0d passes for %0d narrow searches of %0d passes",
                                                                 value, searches, NARROW_PASSES));
    env.read("ACQ_JOBS_DONE", value);
    env.check(int'(value[15:0]) == searches, $sformatf("%0d jobs done for %0d results", value[15:0], searches));
    env.read("MGR_REACQ_LO", value);
    env.check(value == 0, $sformatf("no channel left waiting, MGR_REACQ_LO %h", value));
    env.read("MGR_EVENTS", value);
    env.check(value[15:0] == 0, $sformatf("no event dropped, MGR_EVENTS %h", value));
    env.read_sample(n);
    $display("[%0d] end at sample %0d, %0d searches", env.cycle, n, searches);
    env.finish();
  end
end
