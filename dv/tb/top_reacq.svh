// Loss of lock on every channel at once with reacquisition

if (1) begin : top_reacq
  bit selected = kg_tb_test_pkg::picked("top_reacq");

  localparam int CHANNELS = 4;
  localparam int LOCK_COUNT = 10;
  localparam int DUMP_MS = 10;
  localparam int LOSS_MS = (LOCK_COUNT + 2) * DUMP_MS;
  localparam int SEARCH_MS = 200;
  localparam int RELOCK_MS = 300;

  int satellites[CHANNELS];
  bit locked[CHANNELS];
  search_event_t results[CHANNELS];
  bit lost[CHANNELS];
  bit searched[CHANNELS];
  bit restarted[CHANNELS];
  bit released[CHANNELS];
  int dumps_after_commit[CHANNELS];
  bit lost_in_record[CHANNELS];
  bit relocked[CHANNELS];
  bit start_checked[CHANNELS];
  longint counted_to[CHANNELS] = '{default: -1};

  function automatic int count_locked();
    int count = 0;
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (record.channel < CHANNELS && !record.flags[FLAG_DISCARDED] && record.track_state == TRACK_LOCKED) begin
        locked[record.channel] = 1'b1;
      end
    end
    foreach (locked[c]) count += locked[c];
    return count;
  endfunction

  // Follow each channel's tracking state from its records after the commit, counting each record once
  function automatic void watch_records();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || lost_in_record[c]) continue;
      if (int'(record.gen) != env.expected_gen[c] || sample <= counted_to[c]) continue;
      counted_to[c] = sample;
      dumps_after_commit[c]++;
      if (record.track_state == TRACK_LOST) begin
        lost_in_record[c] = 1'b1;
        $display("[%0d] channel %0d lost on dump %0d after the commit, code lock %0d", env.cycle, c,
                 dumps_after_commit[c], record.flags[FLAG_CODE_LOCK]);
        env.check(!record.flags[FLAG_CODE_LOCK], $sformatf("channel %0d lost with its code lock clear", c));
      end
    end
  endfunction

  // Check the records that came in before a channel moves to a new generation
  function automatic void settle_records();
    watch_records();
    env.drain(1'b0);
  endfunction

  // Check each restarted channel's start against the generator once a measurement has fixed its sample
  function automatic void check_starts();
    foreach (satellites[c]) begin
      if (restarted[c] && !start_checked[c] && env.models[c].start_known) begin
        check_handoff_start(c, satellites[c]);
        start_checked[c] = 1'b1;
      end
    end
  endfunction

  // Look for a lock of each restarted channel on its new generation
  function automatic void watch_relock();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || !restarted[c] || relocked[c]) continue;
      if (int'(record.gen) == env.expected_gen[c] && record.track_state == TRACK_LOCKED) begin
        relocked[c] = 1'b1;
        $display("[%0d] channel %0d locked again on generation %0d", env.cycle, c, record.gen);
      end
    end
  endfunction

  // Take every event in the window and follow each channel through loss, search and restart
  task automatic take_events();
    logic [31:0] value;
    search_event_t event_seen;
    longint n;
    forever begin
      env.read("MGR_EVENTS", value);
      if (!value[env.shift("MGR_EVENTS_VALID")]) break;
      read_event(event_seen);
      pop_event();
      $display("[%0d] event %s channel %0d gen %0d reacq %0d pass %0d", env.cycle, event_names[event_seen.kind%5],
               event_seen.channel, event_seen.gen, event_seen.reacq, event_seen.pass);
      if (event_seen.channel >= CHANNELS) begin
        env.check(1'b0, $sformatf("event for channel %0d", event_seen.channel));
        continue;
      end
      case (event_seen.kind)
        EVENT_LOST: lost[event_seen.channel] = 1'b1;
        EVENT_RESULT: begin
          env.check(event_seen.reacq && lost[event_seen.channel] && !searched[event_seen.channel], $sformatf(
                    "one reacquisition result for channel %0d after its loss", event_seen.channel));
          results[event_seen.channel] = event_seen;
          searched[event_seen.channel] = 1'b1;
        end
        EVENT_STARTED: begin
          env.check(searched[event_seen.channel] && results[event_seen.channel].pass, $sformatf(
                    "channel %0d restarted after a passing search", event_seen.channel));
          watch_records();
          settle_to_new_generation();
          env.read_sample(n);
          model_handoff(event_seen.channel, satellites[event_seen.channel], event_seen.gen,
                        results[event_seen.channel], n + 64);
          restarted[event_seen.channel] = 1'b1;
        end
        EVENT_RELEASED: begin
          env.check(searched[event_seen.channel] && !results[event_seen.channel].pass, $sformatf(
                    "channel %0d released after a failed search", event_seen.channel));
          settle_records();
          released[event_seen.channel] = 1'b1;
          env.expected_gen[event_seen.channel] = event_seen.gen;
        end
        default: env.check(1'b0, $sformatf("unexpected event kind %0d", event_seen.kind));
      endcase
    end
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic int max_ms = 400;
    automatic int elapsed_ms = 0;
    automatic int done;

    if ($value$plusargs("max_ms=%d", max_ms)) $display("top_reacq: run at most %0d ms", max_ms);
    env.setup("top_reacq", 2_000_000 + longint'(max_ms + LOSS_MS + SEARCH_MS + RELOCK_MS) * SAMPLE_RATE_HZ / 1000 *
              CYCLES_PER_SAMPLE);
    foreach (satellites[c]) satellites[c] = env.add_satellite(45.0);
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    setup_handoff(1'b1);
    env.write("REACQ_SEARCH", (1 << env.shift("REACQ_SEARCH_COARSE_BINS")) | (1 << env.shift(
              "REACQ_SEARCH_NONCOH_COUNT")));
    env.write("REACQ_THRESHOLDS", ((20 * 256) << env.shift("REACQ_THRESHOLDS_T1")) | ((2 * 256) << env.shift(
              "REACQ_THRESHOLDS_T2")));
    env.write("ACQ_CTRL", 1);
    env.read_sample(n);
    foreach (satellites[c]) env.start_on_satellite(c, satellites[c], 0, n + 2000);
    env.read_sample(n);
    env.enable_measurements(n + 1000, SAMPLE_RATE_HZ / 1000);

    // Lock every channel
    while (elapsed_ms < max_ms && count_locked() < CHANNELS) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      elapsed_ms++;
      void'(count_locked());
      env.drain(1'b0);
      if (elapsed_ms % 20 == 0) $display("[%0d] %0d ms: %0d of %0d channels locked", env.cycle, elapsed_ms,
                                         count_locked(), CHANNELS);
    end
    env.check(count_locked() == CHANNELS, $sformatf("%0d of %0d channels locked within %0d ms", count_locked(),
                                                    CHANNELS, elapsed_ms));

    // Raise the C/N0 floor with reacquisition set
    // Every later dump is bad for the code lock detector, whose count falls by one per dump from at most
    // LOCK_COUNT, so loss of lock comes on the LOCK_COUNT-th 10 ms dump after the setting takes effect.
    env.drain(1'b0);
    foreach (satellites[c]) begin
      env.write("CH_LOCK_CFG", (LOCK_COUNT << env.shift("CH_LOCK_CFG_LOCK_COUNT")) | (1 << env.shift(
                "CH_LOCK_CFG_REACQUIRE")) | (32'hFFFF << env.shift("CH_LOCK_CFG_CN0_LOCK_MIN")), c);
      env.write("CMD_COMMIT", (c << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
                "CMD_COMMIT_OP")));
      env.wait_command_taken();
    end

    // Wait for every channel to lose lock
    done = 0;
    for (int ms = 0; ms < LOSS_MS && done < CHANNELS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      take_events();
      watch_records();
      env.drain(1'b0);
      done = 0;
      foreach (satellites[c]) done += lost[c] && lost_in_record[c];
    end
    foreach (satellites[c]) begin
      env.check(lost[c] && lost_in_record[c] && dumps_after_commit[c] <= LOCK_COUNT + 1, $sformatf(
                "channel %0d lost lock within %0d dumps of the commit: event %0d, record %0d after %0d dumps", c,
                LOCK_COUNT + 1, lost[c], lost_in_record[c], dumps_after_commit[c]));
    end

    // Search every channel, then restart or release it
    // Events are taken ahead of the records of each millisecond, because a restarted channel's first record can
    // arrive in the same millisecond as its STARTED event and would otherwise be checked against the old generation.
    done = 0;
    for (int ms = 0; ms < SEARCH_MS && done < CHANNELS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      take_events();
      watch_relock();
      env.drain(1'b0);
      check_starts();
      done = 0;
      foreach (satellites[c]) done += restarted[c] || released[c];
      if (ms % 20 == 19) $display("[%0d] %0d ms after the losses: %0d of %0d channels restarted or released",
                                  env.cycle, ms + 1, done, CHANNELS);
    end
    foreach (satellites[c]) begin
      env.check(lost[c] && searched[c] && (restarted[c] != released[c]), $sformatf(
                "channel %0d: lost %0d searched %0d restarted %0d released %0d", c, lost[c], searched[c], restarted[c],
                released[c]));
    end

    // Lock again on the new generation
    for (int ms = 0; ms < RELOCK_MS; ms++) begin
      done = 0;
      foreach (satellites[c]) done += !restarted[c] || (relocked[c] && start_checked[c]);
      if (done == CHANNELS) break;
      env.samples(SAMPLE_RATE_HZ / 1000);
      take_events();
      watch_relock();
      env.drain(1'b0);
      check_starts();
      if (ms % 20 == 19) $display("[%0d] %0d ms after the searches: %0d of %0d channels locked again or released",
                                  env.cycle, ms + 1, done, CHANNELS);
    end
    foreach (satellites[c]) begin
      if (restarted[c]) env.check(relocked[c], $sformatf("channel %0d locked again within %0d ms", c, RELOCK_MS));
      if (restarted[c]) env.check(start_checked[c], $sformatf("channel %0d start sample known from the measurements", c));
    end
    env.read("MGR_REACQ_LO", value);
    env.check(value == 0, $sformatf("no channel left waiting, MGR_REACQ_LO %h", value));
    env.read("MGR_EVENTS", value);
    env.check(value[15:0] == 0, $sformatf("no event dropped, MGR_EVENTS %h", value));
    env.finish();
  end
end
