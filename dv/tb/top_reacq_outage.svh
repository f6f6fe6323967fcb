// Common signal outage and reacquisition on the signals' return

if (1) begin : top_reacq_outage
  bit selected = kg_tb_test_pkg::picked("top_reacq_outage");

  localparam int CHANNELS = 3;
  localparam int LOCK_COUNT = 2;
  // Start the restarted channels with the lock count of the loop's pull-in figures. With two, two good 1 ms dumps
  // can declare lock while the FLL still settles from the handoff's Doppler error, and the 10 ms loop then loses it.
  localparam int HANDOFF_LOCK_COUNT = 10;
  localparam int COARSE_BINS = 1;
  localparam int SNAPSHOTS = 1;
  // Hold the signals off for twelve 10 ms dumps, several more than the PLL and FLL detectors take to declare the
  // loss. A longer outage would need more than the 15 retries the field holds with one snapshot per window.
  localparam int OUTAGE_MS = 120;
  localparam int LOCK_MS = 200;
  localparam int RELOCK_MS = 300;
  // Lock bound of a handed-off start in the loop engine's specification
  localparam int LOCK_BOUND_MS = 100;
  // Watch the relocked channels long enough for a loss to be declared on 10 ms dumps
  localparam int HOLD_MS = (HANDOFF_LOCK_COUNT + 2) * 10;
  localparam real FINE_BIN_HZ = 62.5;
  localparam int STEPS_PER_MS = 10;
  localparam int SAMPLES_PER_MS = SAMPLE_RATE_HZ / 1000;
  localparam int PASS_SAMPLES = 40_920 / CYCLES_PER_SAMPLE;
  localparam int NARROW_BLOCKS = 3;
  localparam int NARROW_PASSES = NARROW_BLOCKS * COARSE_BINS * SNAPSHOTS;
  localparam int CAPTURE_PASSES = 80 * SNAPSHOTS;
  localparam int RETRIES_MAX = 15;
  localparam int HANDOFF_SAMPLES = SAMPLE_RATE_HZ / 100_000;

  int satellites[CHANNELS];
  int retries;
  logic [31:0] pullin_reset;
  int first_records[CHANNELS];
  bit aligned[CHANNELS];
  bit locked[CHANNELS];
  track_record_t latest[CHANNELS];
  longint loss_sample[CHANNELS];
  bit lost[CHANNELS];
  int results_seen[CHANNELS];
  int early_windows[CHANNELS];
  longint windows[CHANNELS][$];
  search_event_t results[CHANNELS];
  bit restarted[CHANNELS];
  bit released[CHANNELS];
  bit start_checked[CHANNELS];
  bit relocked[CHANNELS];
  longint relock_sample[CHANNELS];
  bit holding;
  bit held[CHANNELS];
  longint outage_first;
  longint outage_end;
  bit signals_on = 1'b1;

  // Turn each satellite's carrier onto its channel's replica from the second prompt, which shortens the pull-in.
  // The first interval can be a few samples long. The Costas error is taken modulo half a cycle, because the
  // pilot sign is not known yet.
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
      $display("[%0d] channel %0d carrier %.3f cycle off the replica, generator turned to it", env.cycle, c, angle);
    end
  endfunction

  function automatic int count_locked();
    int count = 0;
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (record.channel >= CHANNELS || record.flags[FLAG_DISCARDED] ||
          int'(record.gen) != env.expected_gen[record.channel])
        continue;
      latest[record.channel] = record;
      if (record.track_state == TRACK_LOCKED) locked[record.channel] = 1'b1;
    end
    foreach (locked[c]) count += locked[c];
    return count;
  endfunction

  // Note the dump that declared each channel's first loss of lock
  function automatic void watch_losses();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || loss_sample[c] >= 0) continue;
      if (int'(record.gen) != env.expected_gen[c] || record.track_state != TRACK_LOST) continue;
      loss_sample[c] = longint'({record.sample_hi, record.sample_lo});
      $display("[%0d] channel %0d lost lock on the dump at sample %0d, %.2f ms into the outage", env.cycle, c,
               loss_sample[c], real'(loss_sample[c] - outage_first) / real'(SAMPLES_PER_MS));
    end
  endfunction

  // Note the first locked dump of each restarted channel on its new generation
  function automatic void watch_relock();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || !restarted[c] || relocked[c]) continue;
      if (int'(record.gen) != env.expected_gen[c] || record.track_state != TRACK_LOCKED ||
          !record.flags[FLAG_PLL_LOCK])
        continue;
      relocked[c] = 1'b1;
      relock_sample[c] = longint'({record.sample_hi, record.sample_lo});
      $display("[%0d] channel %0d locked again on generation %0d at sample %0d", env.cycle, c, record.gen,
               relock_sample[c]);
    end
  endfunction

  // Note any record of a relocked channel out of TRACK_LOCKED while the hold lasts
  function automatic void watch_hold();
    if (!holding) return;
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || int'(record.gen) != env.expected_gen[c]) continue;
      if (held[c] && record.track_state != TRACK_LOCKED) begin
        held[c] = 1'b0;
        $display("[%0d] channel %0d left TRACK_LOCKED on the dump at sample %0d, state %0d", env.cycle, c,
                 longint'({record.sample_hi, record.sample_lo}), record.track_state);
      end
    end
  endfunction

  // Take every event in the window and follow each channel through loss, searches and restart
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
                    "channel %0d loses lock once, in the outage", event_seen.channel));
          lost[event_seen.channel] = 1'b1;
        end
        EVENT_RESULT: begin
          env.check(event_seen.reacq && event_seen.tag == event_seen.channel && lost[event_seen.channel] &&
                        !restarted[event_seen.channel], $sformatf(
                    "reacquisition result for channel %0d after its loss and before its restart", event_seen.channel));
          env.check(signals_on || !event_seen.pass, $sformatf(
                    "channel %0d search fails while the signals are off", event_seen.channel));
          if (windows[event_seen.channel].size() > 0) begin
            env.check(event_seen.n0 > windows[event_seen.channel][$], $sformatf(
                      "channel %0d retried on window %0d after window %0d", event_seen.channel, event_seen.n0,
                      windows[event_seen.channel][$]));
          end
          windows[event_seen.channel].push_back(event_seen.n0);
          results[event_seen.channel] = event_seen;
          results_seen[event_seen.channel]++;
          if (!signals_on || event_seen.n0 < outage_end) early_windows[event_seen.channel]++;
        end
        EVENT_STARTED: begin
          env.check(results_seen[event_seen.channel] > 0 && results[event_seen.channel].pass, $sformatf(
                    "channel %0d restarted after a passing search", event_seen.channel));
          settle_to_new_generation();
          model_handoff(event_seen.channel, satellites[event_seen.channel], event_seen.gen,
                        results[event_seen.channel], n + 64);
          restarted[event_seen.channel] = 1'b1;
        end
        EVENT_RELEASED: begin
          env.check(1'b0, $sformatf("channel %0d released after %0d results", event_seen.channel,
                                    results_seen[event_seen.channel]));
          watch_losses();
          watch_relock();
          watch_hold();
          env.drain(1'b0);
          released[event_seen.channel] = 1'b1;
          env.expected_gen[event_seen.channel] = event_seen.gen;
        end
        default: env.check(1'b0, $sformatf("unexpected event kind %0d", event_seen.kind));
      endcase
    end
  endtask

  // Run one millisecond with the event window read ten times
  task automatic run_ms();
    for (int step = 0; step < STEPS_PER_MS; step++) begin
      env.samples(SAMPLES_PER_MS / STEPS_PER_MS);
      watch_losses();
      watch_relock();
      watch_hold();
      take_events();
    end
    watch_losses();
    watch_relock();
    watch_hold();
    env.drain(1'b0);
    foreach (satellites[c]) begin
      if (restarted[c] && !start_checked[c] && env.models[c].start_known) begin
        automatic real signal_ms = real'(results[c].n0 + SNAPSHOT_SAMPLES - outage_end) / real'(SAMPLES_PER_MS);
        $display("[%0d] channel %0d restarted from the window at %0d with %.2f ms of signal, bound %.0f fine bins",
                 env.cycle, c, results[c].n0, signal_ms, doppler_bound_bins(results[c].n0));
        check_handoff_start(c, satellites[c], FINE_BIN_HZ * doppler_bound_bins(results[c].n0));
        start_checked[c] = 1'b1;
      end
    end
  endtask

  // Doppler bound in fine bins of a restart from the window at n0. A window that straddles the return is held to
  // two fine bins when it holds less than 9 ms of signal, because the peak of a shorter signal is wider.
  function automatic real doppler_bound_bins(longint n0);
    longint present = n0 + SNAPSHOT_SAMPLES - outage_end;
    if (present <= 0) return 0.0;
    if (n0 >= outage_end || present >= 9 * longint'(SAMPLES_PER_MS)) return 1.0;
    return 2.0;
  endfunction

  // Remove or restore every satellite's signal from the next sample the antenna draws
  function automatic longint switch_signals(bit on);
    foreach (env.generator.satellites[s]) begin
      if (on) env.generator.satellites[s].set_cn0(env.generator.satellites[s].cn0_dbhz);
      else env.generator.satellites[s].amplitude = 0.0;
    end
    signals_on = on;
    return env.edges(0) + 1 - env.antenna_offset[0];
  endfunction

  // Recovery bound after a common outage, T = 160 N + (2k - 1) s + 5 passes plus 10 us of handoff, in samples
  function automatic longint restart_bound();
    longint passes = 160 * SNAPSHOTS + (2 * CHANNELS - 1) * NARROW_PASSES + 5;
    return passes * PASS_SAMPLES + HANDOFF_SAMPLES;
  endfunction

  // Windows that start before the return and that a channel may fail on, (R - E) / (80 N passes) + 2
  function automatic int windows_before_return(int channel);
    return int'((outage_end - loss_sample[channel]) / (CAPTURE_PASSES * PASS_SAMPLES)) + 2;
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic longint last_restart = -1;
    automatic int elapsed_ms = 0;
    automatic int restart_ms;
    automatic int done;
    automatic int passes;

    restart_ms = int'(restart_bound() / SAMPLES_PER_MS) + 10;
    env.setup("top_reacq_outage", 2_000_000 + longint'(LOCK_MS + OUTAGE_MS + restart_ms + RELOCK_MS + HOLD_MS) *
              SAMPLES_PER_MS * CYCLES_PER_SAMPLE);
    foreach (satellites[c]) begin
      satellites[c] = env.add_satellite(45.0);
      loss_sample[c] = -1;
      relock_sample[c] = -1;
    end
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    setup_handoff(1'b1, HANDOFF_LOCK_COUNT, 30 * 256, 1'b1);

    // Cover every window that can start before the return, with the loss in the outage
    retries = OUTAGE_MS * SAMPLES_PER_MS / (CAPTURE_PASSES * PASS_SAMPLES) + 2;
    env.check(retries <= RETRIES_MAX, $sformatf("%0d retries for a %0d ms outage fit REACQ_SEARCH.RETRIES", retries,
                                                OUTAGE_MS));
    env.write("REACQ_SEARCH", (COARSE_BINS << env.shift("REACQ_SEARCH_COARSE_BINS")) | (SNAPSHOTS << env.shift(
              "REACQ_SEARCH_NONCOH_COUNT")) | (retries << env.shift("REACQ_SEARCH_RETRIES")));
    env.write("REACQ_THRESHOLDS", ((20 * 256) << env.shift("REACQ_THRESHOLDS_T1")) | ((2 * 256) << env.shift(
              "REACQ_THRESHOLDS_T2")));
    env.write("ACQ_CTRL", 1);

    // Start every channel on its satellite with reacquisition set. The pull-in schedule applies to every
    // channel in pull-in, and these host starts carry the test's own gains, so it is held off until they
    // lock and then given back its reset value for the restarts
    env.read("LOOP_PULLIN", pullin_reset);
    env.write("LOOP_PULLIN", 0);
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
      if (elapsed_ms % 10 == 0) begin
        $display("[%0d] %0d ms: %0d of %0d channels locked", env.cycle, elapsed_ms, count_locked(), CHANNELS);
        foreach (latest[c]) begin
          $display("  channel %0d: state %0d, PLL %0d FLL %0d code %0d, C/N0 %.1f dB-Hz, prompt angle %.3f cycle", c,
                   latest[c].track_state, latest[c].flags[FLAG_PLL_LOCK], latest[c].flags[FLAG_FLL_LOCK],
                   latest[c].flags[FLAG_CODE_LOCK], real'(latest[c].cn0) / 256.0,
                   $atan2(real'(latest[c].pilot_q), real'(latest[c].pilot_i)) / KG_TWO_PI);
        end
      end
    end
    env.check(count_locked() == CHANNELS, $sformatf("%0d of %0d channels locked within %0d ms", count_locked(),
                                                    CHANNELS, elapsed_ms));
    env.write("LOOP_PULLIN", pullin_reset);
    env.write("ACQ_CLEAR", 1);

    // Remove every signal
    outage_first = switch_signals(1'b0);
    $display("[%0d] signals off from sample %0d for %0d ms, %0d retries", env.cycle, outage_first, OUTAGE_MS,
             retries);
    for (int ms = 0; ms < OUTAGE_MS; ms++) begin
      run_ms();
      if (ms % 10 == 9) begin
        done = 0;
        foreach (lost[c]) done += lost[c];
        $display("[%0d] %0d ms into the outage: %0d of %0d channels lost", env.cycle, ms + 1, done, CHANNELS);
      end
    end
    foreach (satellites[c]) begin
      env.check(lost[c] && loss_sample[c] >= outage_first, $sformatf(
                "channel %0d lost lock in the outage: event %0d, record at %0d", c, lost[c], loss_sample[c]));
    end

    // Bring the signals back and wait for every restart
    outage_end = switch_signals(1'b1);
    $display("[%0d] signals back from sample %0d, bound to the last restart %0d samples (%.2f ms)", env.cycle,
             outage_end, restart_bound(), real'(restart_bound()) / real'(SAMPLES_PER_MS));
    for (int ms = 0; ms < restart_ms; ms++) begin
      done = 0;
      foreach (satellites[c]) done += start_checked[c] || released[c];
      if (done == CHANNELS) break;
      run_ms();
      if (ms % 10 == 9) $display("[%0d] %0d ms after the return: %0d of %0d channels restarted", env.cycle, ms + 1,
                                 done, CHANNELS);
    end

    // Restarts against the bound
    foreach (satellites[c]) begin
      env.check(restarted[c] && start_checked[c], $sformatf(
                "channel %0d restarted with its start known: %0d searches, restarted %0d released %0d", c,
                results_seen[c], restarted[c], released[c]));
      env.check(results_seen[c] <= retries + 1, $sformatf("channel %0d searched %0d times with %0d retries", c,
                                                          results_seen[c], retries));
      env.check(early_windows[c] <= windows_before_return(c), $sformatf(
                "channel %0d searched on %0d windows that start before the return, at most %0d", c,
                early_windows[c], windows_before_return(c)));
      if (start_checked[c]) begin
        $display("channel %0d lost at %0d, restarted at %0d, %.2f ms after the return, %0d searches", c,
                 loss_sample[c], env.models[c].start_sample,
                 real'(env.models[c].start_sample - outage_end) / real'(SAMPLES_PER_MS), results_seen[c]);
        if (env.models[c].start_sample > last_restart) last_restart = env.models[c].start_sample;
      end
    end
    env.check(last_restart >= 0 && last_restart - outage_end <= restart_bound(), $sformatf(
              "last restart %0d samples (%.2f ms) after the return, bound %0d samples (%.2f ms)",
              last_restart - outage_end, real'(last_restart - outage_end) / real'(SAMPLES_PER_MS), restart_bound(),
              real'(restart_bound()) / real'(SAMPLES_PER_MS)));

    // Lock of every restarted channel within RELOCK_MS of its restart
    for (int ms = 0; ms < RELOCK_MS; ms++) begin
      done = 0;
      foreach (satellites[c]) done += !restarted[c] || relocked[c];
      if (done == CHANNELS) break;
      run_ms();
      if (ms % 10 == 9) $display("[%0d] %0d ms after the restarts: %0d of %0d channels locked again", env.cycle,
                                 ms + 1, done, CHANNELS);
    end
    foreach (satellites[c]) begin
      automatic longint lock_samples = relock_sample[c] - env.models[c].start_sample;
      if (!restarted[c] || !start_checked[c]) continue;
      env.check(relocked[c] && lock_samples <= longint'(LOCK_BOUND_MS) * SAMPLES_PER_MS, $sformatf(
                "channel %0d locked %0d (TRACK_LOCKED with PLL lock) %.2f ms after its restart, bound %0d ms", c,
                relocked[c], real'(lock_samples) / real'(SAMPLES_PER_MS), LOCK_BOUND_MS));
    end

    // Hold with the signals present, where no relocked channel may leave TRACK_LOCKED
    foreach (held[c]) held[c] = restarted[c] && relocked[c];
    holding = 1'b1;
    for (int ms = 0; ms < HOLD_MS; ms++) run_ms();
    holding = 1'b0;
    foreach (satellites[c]) begin
      if (!restarted[c] || !relocked[c]) continue;
      env.check(held[c], $sformatf("channel %0d stayed in TRACK_LOCKED for %0d ms after the relocks", c, HOLD_MS));
    end

    // Every channel lost before a window and not yet restarted is searched on it
    foreach (windows[c]) begin
      foreach (windows[c][i]) begin
        foreach (satellites[d]) begin
          automatic bit shared = 1'b0;
          if (loss_sample[d] < 0 || loss_sample[d] >= windows[c][i] || windows[d].size() == 0) continue;
          if (windows[d][$] < windows[c][i]) continue;
          foreach (windows[d][j]) shared |= windows[d][j] == windows[c][i];
          env.check(shared, $sformatf("channel %0d, lost at %0d, searched on the window at %0d of channel %0d", d,
                                      loss_sample[d], windows[c][i], c));
        end
      end
    end

    // Narrow searches only
    done = 0;
    foreach (results_seen[c]) done += results_seen[c];
    env.read("ACQ_PASSES", value);
    passes = int'(value);
    env.check(passes == done * NARROW_PASSES, $sformatf("%0d passes for %0d narrow searches of %0d passes", passes,
                                                        done, NARROW_PASSES));
    env.read("ACQ_JOBS_DONE", value);
    env.check(int'(value[15:0]) == done, $sformatf("%0d jobs done for %0d results", value[15:0], done));
    env.read("MGR_REACQ_LO", value);
    env.check(value == 0, $sformatf("no channel left waiting, MGR_REACQ_LO %h", value));
    env.read("MGR_EVENTS", value);
    env.check(value[15:0] == 0, $sformatf("no event dropped, MGR_EVENTS %h", value));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    env.finish();
  end
end
