// Host stop and release during reacquisition

if (1) begin : top_reacq_stop
  bit selected = kg_tb_test_pkg::picked("top_reacq_stop");

  localparam int CHANNELS = 4;
  localparam int LOCK_COUNT = 10;
  localparam int DUMP_MS = 10;
  localparam int HOLD_BINS = 11;
  localparam int HOLD_SNAPSHOTS = 2;
  localparam int HOLD_PASSES = SEARCH_BLOCKS * HOLD_BINS * HOLD_SNAPSHOTS;
  localparam int HOLD_TAG = 77;

  int satellites[CHANNELS];
  bit locked[CHANNELS];
  int waiting = -1;
  int searching = -1;
  bit lost[CHANNELS];
  int lost_gen[CHANNELS];
  int dumps_after_commit[CHANNELS];
  int results_seen[CHANNELS];
  bit hold_done;
  int unexpected;

  function automatic int count_locked();
    int count = 0;
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (record.channel < CHANNELS && !record.flags[FLAG_DISCARDED] && record.track_state == TRACK_LOCKED &&
          !locked[record.channel]) begin
        locked[record.channel] = 1'b1;
        if (waiting < 0) waiting = int'(record.channel);
        else if (searching < 0) searching = int'(record.channel);
      end
    end
    foreach (locked[c]) count += locked[c];
    return count;
  endfunction

  // Count each channel's live dumps since the commit
  function automatic void count_dumps();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int c = int'(record.channel);
      if (c >= CHANNELS || record.flags[FLAG_DISCARDED] || int'(record.gen) != env.expected_gen[c]) continue;
      dumps_after_commit[c]++;
    end
  endfunction

  // Take every event in the window
  task automatic take_events();
    logic [31:0] value;
    search_event_t event_seen;
    forever begin
      env.read("MGR_EVENTS", value);
      if (!value[env.shift("MGR_EVENTS_VALID")]) break;
      read_event(event_seen);
      pop_event();
      $display("[%0d] event %s channel %0d gen %0d tag %0d reacq %0d pass %0d", env.cycle, event_names[event_seen.kind%5],
               event_seen.channel, event_seen.gen, event_seen.tag, event_seen.reacq, event_seen.pass);
      if (event_seen.kind == EVENT_RESULT && !event_seen.reacq && event_seen.tag == HOLD_TAG) begin
        hold_done = 1'b1;
        continue;
      end
      if (event_seen.channel >= CHANNELS) begin
        env.check(1'b0, $sformatf("event for channel %0d", event_seen.channel));
        continue;
      end
      case (event_seen.kind)
        EVENT_LOST: begin
          env.check(!lost[event_seen.channel] && event_seen.gen == env.expected_gen[event_seen.channel], $sformatf(
                    "one loss of channel %0d with its generation %0d", event_seen.channel, event_seen.gen));
          lost[event_seen.channel] = 1'b1;
          lost_gen[event_seen.channel] = event_seen.gen;
        end
        EVENT_RESULT: begin
          env.check(event_seen.reacq && event_seen.channel == searching && event_seen.gen == lost_gen[searching],
                    $sformatf("reacquisition result only for channel %0d with its lost generation %0d",
                              searching, lost_gen[searching]));
          results_seen[event_seen.channel]++;
        end
        default: begin
          unexpected++;
          env.check(1'b0, $sformatf("no %s event after a host stop or release", event_names[event_seen.kind%5]));
        end
      endcase
    end
  endtask

  // Commit STOP or RELEASE, then move the model to the new generation once older records are out
  task automatic stop_channel(int channel, string op);
    env.drain(1'b0);
    env.write("CMD_COMMIT", (channel << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command(op) << env.shift(
              "CMD_COMMIT_OP")));
    env.wait_command_taken();
    env.samples(SAMPLE_RATE_HZ / 1000);
    env.drain(1'b0);
    env.expected_gen[channel] = (env.expected_gen[channel] + 1) % 256;
    $display("[%0d] channel %0d: %s committed, generation %0d", env.cycle, channel, op, env.expected_gen[channel]);
  endtask

  function automatic bit bit_of(logic [31:0] value, int channel);
    return value[channel];
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic int max_ms = 400;
    automatic int elapsed_ms = 0;
    automatic search_job_t hold;
    automatic logic [31:0] passes;

    if ($value$plusargs("max_ms=%d", max_ms)) $display("top_reacq_stop: run at most %0d ms", max_ms);
    env.setup("top_reacq_stop", 2_000_000 + longint'(max_ms + 400) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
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

    // Lock two of the channels, and leave the others tracking
    while (elapsed_ms < max_ms && count_locked() < 2) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      elapsed_ms++;
      void'(count_locked());
      env.drain(1'b0);
      if (elapsed_ms % 20 == 0) $display("[%0d] %0d ms: %0d of %0d channels locked", env.cycle, elapsed_ms,
                                         count_locked(), CHANNELS);
    end
    env.check(count_locked() >= 2, $sformatf("%0d of %0d channels locked within %0d ms", count_locked(), CHANNELS,
                                             elapsed_ms));
    if (searching < 0) env.finish();
    $display("[%0d] channel %0d will wait and channel %0d will search", env.cycle, waiting, searching);

    // Raise the C/N0 floor of both channels with reacquisition set
    env.drain(1'b0);
    foreach (satellites[c]) begin
      if (c != waiting && c != searching) continue;
      env.write("CH_LOCK_CFG", (LOCK_COUNT << env.shift("CH_LOCK_CFG_LOCK_COUNT")) | (1 << env.shift(
                "CH_LOCK_CFG_REACQUIRE")) | (32'hFFFF << env.shift("CH_LOCK_CFG_CN0_LOCK_MIN")), c);
      env.write("CMD_COMMIT", (c << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
                "CMD_COMMIT_OP")));
      env.wait_command_taken();
    end

    // Busy the engine with a long host search before the losses
    while (dumps_after_commit[waiting] < LOCK_COUNT - 5 || dumps_after_commit[searching] < LOCK_COUNT - 5) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      count_dumps();
      take_events();
      env.drain(1'b0);
    end
    env.check(!lost[waiting] && !lost[searching], "no loss before the host search");
    hold = job_for_satellite(satellites[waiting], HOLD_TAG);
    hold.coarse_bins = HOLD_BINS;
    hold.noncoh_count = HOLD_SNAPSHOTS;
    hold.first_block = 0;
    hold.last_block = SEARCH_BLOCKS - 1;
    push_job(hold);

    // Wait for both losses while the host search runs
    for (int ms = 0; ms < 3 * LOCK_COUNT * DUMP_MS && !(lost[waiting] && lost[searching]); ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      take_events();
      env.drain(1'b0);
    end
    env.read("ACQ_PASSES", passes);
    env.check(lost[waiting] && lost[searching] && !hold_done && passes < HOLD_PASSES, $sformatf(
              "both channels lost during the host search: lost %0d %0d, search done %0d after %0d passes",
              lost[waiting], lost[searching], hold_done, passes));
    env.read("MGR_REACQ_LO", value);
    env.check(bit_of(value, waiting) && bit_of(value, searching), $sformatf(
              "both requests wait behind the host search, MGR_REACQ_LO %h", value));

    // Stop the waiting channel
    stop_channel(waiting, "STOP");
    env.read("MGR_REACQ_LO", value);
    env.check(!bit_of(value, waiting) && bit_of(value, searching), $sformatf(
              "the stop clears only its own request, MGR_REACQ_LO %h", value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(!bit_of(value, waiting), $sformatf("channel %0d inactive after the stop, MGR_ACTIVE_LO %h", waiting,
                                                  value));

    // Release the other channel once its search has started
    do begin
      env.core_cycles(2_000);
      env.read("ACQ_PASSES", passes);
    end while (passes <= HOLD_PASSES && env.cycle < env.max_cycles);
    take_events();
    env.read("MGR_REACQ_LO", value);
    env.check(hold_done || passes > HOLD_PASSES, "host search finished");
    env.check(bit_of(value, searching) && results_seen[searching] == 0, $sformatf(
              "channel %0d searching after %0d passes, MGR_REACQ_LO %h", searching, passes, value));
    stop_channel(searching, "RELEASE");
    env.read("MGR_REACQ_LO", value);
    env.check(value == 0, $sformatf("no request left after the release, MGR_REACQ_LO %h", value));

    // The stale result is reported and starts nothing
    for (int ms = 0; ms < 100 && results_seen[searching] == 0; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      take_events();
      env.drain(1'b0);
    end
    env.samples(10 * SAMPLE_RATE_HZ / 1000);
    take_events();
    env.drain(1'b0);
    env.check(hold_done && results_seen[searching] == 1, $sformatf(
              "host search and one stale reacquisition result reported: %0d, %0d", hold_done,
              results_seen[searching]));
    env.read("ACQ_JOBS_DONE", value);
    env.check(value == 2, $sformatf("two searches in all, the stopped channel never searched: %0d", value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(!bit_of(value, waiting) && !bit_of(value, searching), $sformatf(
              "neither channel restarted, MGR_ACTIVE_LO %h", value));
    env.read("MGR_REACQ_LO", value);
    env.check(value == 0, $sformatf("no request left, MGR_REACQ_LO %h", value));
    env.check(unexpected == 0, $sformatf("%0d unexpected events", unexpected));
    env.read("MGR_EVENTS", value);
    env.check(value[15:0] == 0, $sformatf("no event dropped, MGR_EVENTS %h", value));
    env.finish();
  end
end
