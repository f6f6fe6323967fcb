// Loss of lock on every channel at once with reacquisition

if (1) begin : top_reacq
  bit selected = kg_tb_test_pkg::picked("top_reacq");

  localparam int CHANNELS = 4;
  localparam int LOCK_COUNT = 10;
  localparam int DUMP_MS = 10;
  localparam int LOSS_MS = (LOCK_COUNT + 2) * DUMP_MS;
  localparam int SEARCH_MS = 200;
  localparam int RELOCK_MS = 300;
  localparam int COARSE_BINS = 1;
  localparam int SNAPSHOTS = 1;
  localparam int STEPS_PER_MS = 20;
  localparam int SAMPLES_PER_MS = SAMPLE_RATE_HZ / 1000;
  localparam int PASS_SAMPLES = 40_920 / CYCLES_PER_SAMPLE;
  localparam int NARROW_BLOCKS = 3;
  localparam int NARROW_PASSES = NARROW_BLOCKS * COARSE_BINS * SNAPSHOTS;
  localparam int CAPTURE_PASSES = 80 * SNAPSHOTS + 2;
  localparam longint WINDOW_SAMPLES = longint'(SNAPSHOTS) * SNAPSHOT_SAMPLES;
  // The newest sample of a frozen window lies (40,920 N + 2) x DECIMATION samples after the n0 it reports
  localparam longint WINDOW_END = (40_920 * longint'(SNAPSHOTS) + 2) * DECIMATION;
  // A freeze is placed between two polls of ACQ_STATUS, each a few register reads away from its sample read
  localparam longint FREEZE_SLACK = 2 * DECIMATION + 16;
  // The loop engine sends a loss event well within one pass of the dump that declared it
  localparam longint LOSS_LATENCY = PASS_SAMPLES;
  // The design predicts the code phase from the channel's own NCO, which a locked channel holds within a fraction
  // of a chip of the generator. Within two chips of a block edge either block may be the centre.
  localparam int PHASE_MARGIN = 8;
  localparam real DOPPLER_MARGIN_BINS = 0.15;
  localparam real FINE_BIN_HZ = 62.5;

  int satellites[CHANNELS];
  bit locked[CHANNELS];
  search_event_t results[CHANNELS];
  bit lost[CHANNELS];
  int results_seen[CHANNELS];
  bit restarted[CHANNELS];
  bit released[CHANNELS];
  int dumps_after_commit[CHANNELS];
  bit lost_in_record[CHANNELS];
  longint loss_sample[CHANNELS];
  bit relocked[CHANNELS];
  bit start_checked[CHANNELS];
  longint counted_to[CHANNELS] = '{default: -1};

  longint windows[CHANNELS][$];
  longint frozen_n0 = -1;
  longint frozen_end = -1;
  int searches;
  int new_windows;
  int reused_windows;
  int peaks_checked;
  int two_centres;
  int dopplers_checked;

  logic [1:0] bank_frozen;
  longint last_poll = -1;
  longint freeze_low[$];
  longint freeze_high[$];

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

  // Follow each channel's tracking state after the commit and note the dump that declared its loss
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
        automatic kg_truth_t truth = truth_at(satellites[c], 0, sample, 0.0);
        automatic real epoch_error = circular_distance(real'(truth.chip) + truth.chip_fraction, 0.0,
                                                       real'(PRIMARY_LEN));
        lost_in_record[c] = 1'b1;
        loss_sample[c] = sample;
        $display("[%0d] channel %0d lost on dump %0d after the commit, at sample %0d, code lock %0d", env.cycle, c,
                 dumps_after_commit[c], sample, record.flags[FLAG_CODE_LOCK]);
        env.check(!record.flags[FLAG_CODE_LOCK], $sformatf("channel %0d lost with its code lock clear", c));
        env.check(epoch_error <= 0.25 && epoch_error >= -0.25, $sformatf(
                  "channel %0d loss dump at sample %0d is a code epoch of its satellite, %.4f chip off", c, sample,
                  epoch_error));
      end
    end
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

  // Note every freeze of a snapshot bank between two polls, and the channels waiting for a search
  task automatic poll_engine();
    logic [31:0] value;
    logic [1:0] frozen;
    longint n;
    env.read_sample(n);
    env.read("ACQ_STATUS", value);
    frozen = 2'((value >> env.shift("ACQ_STATUS_BANK_FROZEN")) & 32'h3);
    if (frozen != bank_frozen) begin
      env.check(frozen == 2'b01 || frozen == 2'b10, $sformatf("one bank frozen, ACQ_STATUS.BANK_FROZEN %b", frozen));
      env.check(!value[env.shift("ACQ_STATUS_CAPTURE_ANTENNA")], "capturing bank on antenna 0");
      freeze_low.push_back(last_poll);
      freeze_high.push_back(n);
      $display("[%0d] bank frozen %b -> %b between samples %0d and %0d", env.cycle, bank_frozen, frozen, last_poll,
               n);
      bank_frozen = frozen;
    end
    last_poll = n;
    env.read("MGR_REACQ_LO", value);
    foreach (satellites[c]) begin
      if (value[c]) env.check(!restarted[c], $sformatf("channel %0d pending only before its restart", c));
    end
    env.check(value[31:CHANNELS] == 0, $sformatf("only the test's channels pending, MGR_REACQ_LO %h", value));
  endtask

  // Window of a search against the choice rules, with the previous search's window as the frozen one
  function automatic void check_window(search_event_t result);
    int c = result.channel;
    longint last_end = result.n0 + WINDOW_END;
    longint ready;
    longint latest;
    bit reuse = frozen_n0 >= 0 && loss_sample[c] < frozen_n0;

    if (reuse) begin
      $display("[%0d] channel %0d lost at %0d: reuse of the frozen window at %0d expected, searched %0d", env.cycle,
               c, loss_sample[c], frozen_n0, result.n0);
      env.check(result.n0 == frozen_n0, $sformatf(
                "channel %0d, lost at %0d before the frozen window at %0d, searched on it (searched %0d)", c,
                loss_sample[c], frozen_n0, result.n0));
      reused_windows++;
      return;
    end

    $display("[%0d] channel %0d lost at %0d: new window expected after %0d, searched %0d ending at %0d", env.cycle,
             c, loss_sample[c], frozen_n0, result.n0, last_end);
    if (frozen_n0 >= 0) begin
      env.check(result.n0 >= frozen_n0 + WINDOW_SAMPLES, $sformatf(
                "channel %0d new window at %0d starts at or after %0d, where the frozen window ends", c,
                result.n0, frozen_n0 + WINDOW_SAMPLES));
    end

    // Match the window's end with its freeze
    if (freeze_low.size() <= new_windows) begin
      env.check(1'b0, $sformatf("channel %0d new window at %0d with no bank freeze seen", c, result.n0));
    end else begin
      env.check(last_end >= freeze_low[new_windows] - FREEZE_SLACK &&
                last_end <= freeze_high[new_windows] + FREEZE_SLACK, $sformatf(
                "channel %0d window ends at %0d, frozen between %0d and %0d", c, last_end, freeze_low[new_windows],
                freeze_high[new_windows]));
    end

    // Freeze no later than the capture after the previous one, or the loss, and the searches ahead of it allow
    ready = loss_sample[c] + LOSS_LATENCY;
    if (frozen_end >= 0 && frozen_end + longint'(CAPTURE_PASSES) * PASS_SAMPLES > ready)
      ready = frozen_end + longint'(CAPTURE_PASSES) * PASS_SAMPLES;
    latest = ready + longint'((CHANNELS - 1) * NARROW_PASSES + 2) * PASS_SAMPLES;
    env.check(last_end <= latest, $sformatf("channel %0d window ends at %0d, no later than %0d", c, last_end,
                                            latest));
    new_windows++;
    frozen_n0  = result.n0;
    frozen_end = last_end;
  endfunction

  // Every peak inside the three blocks around the block of the generator's phase at the window's n0
  function automatic bit peaks_inside(search_event_t result, int centre);
    for (int p = 0; p < 4; p++) begin
      automatic int offset;
      if (result.power[p] == 0) continue;
      offset = (result.code_phase[p] / NUM_HYPOTHESES - centre + SEARCH_BLOCKS) % SEARCH_BLOCKS;
      if (offset > 1 && offset < SEARCH_BLOCKS - 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_blocks(search_event_t result);
    int c = result.channel;
    real q = quarter_chips_at(satellites[c], result.antenna, result.n0, real'(result.n0_frac) / 256.0);
    int quarter = int'($floor(q)) % QUARTER_CHIPS;
    int block = quarter / NUM_HYPOTHESES;
    int width = (QUARTER_CHIPS - block * NUM_HYPOTHESES < NUM_HYPOTHESES) ? QUARTER_CHIPS - block * NUM_HYPOTHESES :
        NUM_HYPOTHESES;
    int offset = quarter - block * NUM_HYPOTHESES;
    int centres[$];
    bit covered = 1'b0;
    string peaks = "";

    centres.push_back(block);
    if (offset < PHASE_MARGIN) centres.push_back((block + SEARCH_BLOCKS - 1) % SEARCH_BLOCKS);
    if (offset >= width - PHASE_MARGIN) centres.push_back((block + 1) % SEARCH_BLOCKS);
    if (centres.size() > 1) two_centres++;
    foreach (centres[i]) covered |= peaks_inside(result, centres[i]);
    for (int p = 0; p < 4; p++) begin
      if (result.power[p] == 0) continue;
      peaks = {peaks, $sformatf(" %0d", result.code_phase[p])};
      peaks_checked++;
    end
    $display("[%0d] channel %0d: generator at %.1f quarter chips, block %0d (%0d centres), peaks at%s", env.cycle, c,
             q, block, centres.size(), peaks);
    env.check(covered, $sformatf("channel %0d peaks within one block of block %0d, the generator's at n0 %0d", c,
                                block, result.n0));
  endfunction

  // Every peak inside the coarse bins around the fine bin of the generator's Doppler at the loss
  function automatic void check_doppler(search_event_t result);
    int c = result.channel;
    real fine_bins = truth_at(satellites[c], 0, loss_sample[c], 0.0).doppler_hz / FINE_BIN_HZ;
    int low = int'($floor(fine_bins - DOPPLER_MARGIN_BINS + 0.5)) - 16 * (COARSE_BINS / 2) - 8;
    int high = int'($floor(fine_bins + DOPPLER_MARGIN_BINS + 0.5)) + 16 * (COARSE_BINS - 1 - COARSE_BINS / 2) + 7;
    for (int p = 0; p < 4; p++) begin
      if (result.power[p] == 0) continue;
      dopplers_checked++;
      env.check(result.doppler[p] >= low && result.doppler[p] <= high, $sformatf(
                "channel %0d peak %0d at %0d fine bins, searched bins %0d to %0d around %.2f", c, p,
                result.doppler[p], low, high, fine_bins));
    end
  endfunction

  // Check one reacquisition result against the channel, the window choice and the predicted blocks
  function automatic void take_result(search_event_t result);
    int c = result.channel;
    env.check(result.reacq && result.tag == c && result.antenna == 0 && result.gen == env.expected_gen[c], $sformatf(
              "channel %0d result: reacq %0d tag %0d antenna %0d gen %0d, expected gen %0d", c, result.reacq,
              result.tag, result.antenna, result.gen, env.expected_gen[c]));
    env.check(lost[c] && results_seen[c] == 0, $sformatf("one reacquisition result for channel %0d after its loss", c));
    if (!lost_in_record[c]) begin
      env.check(1'b0, $sformatf("channel %0d loss record before its search result", c));
    end else begin
      check_window(result);
      check_blocks(result);
      check_doppler(result);
    end
    windows[c].push_back(result.n0);
    results[c] = result;
    results_seen[c]++;
    searches++;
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
          env.check(!lost[event_seen.channel] && event_seen.gen == env.expected_gen[event_seen.channel], $sformatf(
                    "channel %0d loses lock once, on generation %0d", event_seen.channel, event_seen.gen));
          lost[event_seen.channel] = 1'b1;
        end
        EVENT_RESULT: take_result(event_seen);
        EVENT_STARTED: begin
          env.check(results_seen[event_seen.channel] == 1 && results[event_seen.channel].pass &&
                    event_seen.gen == (env.expected_gen[event_seen.channel] + 1) % 256, $sformatf(
                    "channel %0d restarted on generation %0d after a passing search", event_seen.channel,
                    event_seen.gen));
          watch_records();
          settle_to_new_generation();
          model_handoff(event_seen.channel, satellites[event_seen.channel], event_seen.gen,
                        results[event_seen.channel], n + 64);
          restarted[event_seen.channel] = 1'b1;
        end
        EVENT_RELEASED: begin
          env.check(1'b0, $sformatf("channel %0d released after %0d searches", event_seen.channel,
                                    results_seen[event_seen.channel]));
          watch_records();
          env.drain(1'b0);
          released[event_seen.channel] = 1'b1;
          env.expected_gen[event_seen.channel] = event_seen.gen;
        end
        default: env.check(1'b0, $sformatf("unexpected event kind %0d", event_seen.kind));
      endcase
    end
  endtask

  // Run one millisecond, polling the engine and the event window twenty times
  task automatic run_ms();
    for (int step = 0; step < STEPS_PER_MS; step++) begin
      env.samples(SAMPLES_PER_MS / STEPS_PER_MS);
      watch_records();
      poll_engine();
      take_events();
    end
    watch_records();
    watch_relock();
    env.drain(1'b0);
    check_starts();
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
    setup_handoff(1'b1);
    env.write("REACQ_SEARCH", (COARSE_BINS << env.shift("REACQ_SEARCH_COARSE_BINS")) | (SNAPSHOTS << env.shift(
              "REACQ_SEARCH_NONCOH_COUNT")) | (0 << env.shift("REACQ_SEARCH_RETRIES")));
    env.write("REACQ_THRESHOLDS", ((20 * 256) << env.shift("REACQ_THRESHOLDS_T1")) | ((2 * 256) << env.shift(
              "REACQ_THRESHOLDS_T2")));
    env.write("ACQ_CTRL", 1);
    env.read_sample(n);
    foreach (satellites[c]) env.start_on_satellite(c, satellites[c], 0, n + 2000);
    env.read_sample(n);
    env.enable_measurements(n + 1000, SAMPLES_PER_MS);

    // Lock every channel
    while (elapsed_ms < max_ms && count_locked() < CHANNELS) begin
      env.samples(SAMPLES_PER_MS);
      elapsed_ms++;
      void'(count_locked());
      env.drain(1'b0);
      if (elapsed_ms % 20 == 0) $display("[%0d] %0d ms: %0d of %0d channels locked", env.cycle, elapsed_ms,
                                         count_locked(), CHANNELS);
    end
    env.check(count_locked() == CHANNELS, $sformatf("%0d of %0d channels locked within %0d ms", count_locked(),
                                                    CHANNELS, elapsed_ms));

    // Start from no frozen bank and clear counters
    env.read("ACQ_STATUS", value);
    bank_frozen = 2'((value >> env.shift("ACQ_STATUS_BANK_FROZEN")) & 32'h3);
    env.check(bank_frozen == 0, $sformatf("no bank frozen before the first search, ACQ_STATUS %h", value));
    env.write("ACQ_CLEAR", 1);
    env.read_sample(last_poll);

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
    for (int ms = 0; ms < LOSS_MS; ms++) begin
      done = 0;
      foreach (satellites[c]) done += lost[c] && lost_in_record[c];
      if (done == CHANNELS) break;
      run_ms();
    end
    foreach (satellites[c]) begin
      env.check(lost[c] && lost_in_record[c] && dumps_after_commit[c] <= LOCK_COUNT + 1, $sformatf(
                "channel %0d lost lock within %0d dumps of the commit: event %0d, record %0d after %0d dumps", c,
                LOCK_COUNT + 1, lost[c], lost_in_record[c], dumps_after_commit[c]));
    end

    // Search and restart every channel
    for (int ms = 0; ms < SEARCH_MS; ms++) begin
      done = 0;
      foreach (satellites[c]) done += restarted[c] || released[c];
      if (done == CHANNELS) break;
      run_ms();
      if (ms % 20 == 19) $display("[%0d] %0d ms after the losses: %0d of %0d channels restarted or released",
                                  env.cycle, ms + 1, done, CHANNELS);
    end

    // Lock again on the new generation
    for (int ms = 0; ms < RELOCK_MS; ms++) begin
      done = 0;
      foreach (satellites[c]) done += relocked[c] && start_checked[c];
      if (done == CHANNELS) break;
      run_ms();
      if (ms % 20 == 19) $display("[%0d] %0d ms after the searches: %0d of %0d channels locked again", env.cycle,
                                  ms + 1, done, CHANNELS);
    end

    // Every lost channel restarted from one search, with its start checked
    foreach (satellites[c]) begin
      env.check(lost[c] && results_seen[c] == 1 && restarted[c] && !released[c], $sformatf(
                "channel %0d: lost %0d, %0d searches, restarted %0d, released %0d", c, lost[c], results_seen[c],
                restarted[c], released[c]));
      env.check(start_checked[c], $sformatf("channel %0d start checked against the generator", c));
      env.check(relocked[c], $sformatf("channel %0d locked again within %0d ms", c, RELOCK_MS));
    end

    // Every channel lost before a searched window and not searched earlier is searched on it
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

    // One freeze per new window, and narrow searches only
    env.check(freeze_low.size() == new_windows && new_windows + reused_windows == searches, $sformatf(
              "%0d bank freezes for %0d new windows, %0d reused, %0d searches", freeze_low.size(), new_windows,
              reused_windows, searches));
    env.read("ACQ_PASSES", value);
    env.check(int'(value) == searches * NARROW_PASSES, $sformatf("%0d passes for %0d searches of %0d passes", value,
                                                                 searches, NARROW_PASSES));
    env.read("ACQ_JOBS_DONE", value);
    env.check(int'(value[15:0]) == searches, $sformatf("%0d jobs done for %0d results", value[15:0], searches));
    env.read("MGR_REACQ_LO", value);
    env.check(value == 0, $sformatf("no channel left waiting, MGR_REACQ_LO %h", value));
    env.read("MGR_EVENTS", value);
    env.check(value[15:0] == 0, $sformatf("no event dropped, MGR_EVENTS %h", value));

    done = 0;
    foreach (restarted[c]) done += restarted[c] && start_checked[c];
    $display("top_reacq: %0d channels lost, %0d restarted with their start checked, %0d released", CHANNELS, done,
             CHANNELS - done);
    $display("top_reacq: %0d searches, %0d on new windows and %0d on the frozen one, %0d windows checked", searches,
             new_windows, reused_windows, new_windows + reused_windows);
    $display("top_reacq: %0d peaks in the predicted blocks (%0d searches near a block edge), %0d in the searched bins",
             peaks_checked, two_centres, dopplers_checked);
    env.finish();
  end
end
