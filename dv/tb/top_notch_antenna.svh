// Interference on one antenna: the other antenna's channels, a move between them and a search

if (1) begin : top_notch_antenna
  bit selected = kg_tb_test_pkg::picked("top_notch_antenna");

  localparam int QUIET_CHANNEL = 0;
  localparam int MOVED_CHANNEL = 1;
  localparam int LOUD_CHANNEL = 8;
  localparam int TAG = 9;
  localparam int MOVE_LEAD = 160;
  localparam int DUMP_GUARD = 50;

  // Move a channel to the other antenna at a sample clear of its dumps
  task automatic move_channel(int channel, int antenna);
    longint n;
    longint move_sample;
    forever begin
      env.read_sample(n);
      move_sample = n + MOVE_LEAD;
      if (env.models[channel].next_dump(move_sample - DUMP_GUARD) > move_sample + DUMP_GUARD) break;
      env.samples(4 * DUMP_GUARD);
    end
    env.write("CH_MOVE_SAMPLE_LO", move_sample[31:0], channel);
    env.write("CH_MOVE_SAMPLE_HI", 32'(move_sample[47:32]), channel);
    env.write("CMD_COMMIT", (channel << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("MOVE") << env.shift(
              "CMD_COMMIT_OP")));
    env.models[channel].move(move_sample, antenna);
    env.wait_command_taken();
    $display("[%0d] channel %0d moved to antenna %0d at sample %0d", env.cycle, channel, antenna, move_sample);
  endtask

  initial if (selected) begin
    automatic bit overlap_capture = $test$plusargs("overlap_capture");
    automatic int quiet_satellites[$];
    automatic int loud_satellites[$];
    automatic int target;
    automatic int engage;
    automatic int taps_before;
    automatic real offset_hz;
    automatic real frequency;
    automatic real true_q;
    automatic real true_bins;
    automatic longint n;
    automatic longint on_n;
    automatic longint capture_from;
    automatic int block;
    automatic search_job_t job;
    automatic search_event_t result;
    automatic kg_truth_t truth;
    automatic logic [31:0] value;

    notch_bring_up("top_notch_antenna", 64'd30_000_000);
    if (NUM_ANTENNAS < 2) begin
      env.check(1'b0, "top_notch_antenna needs two antennas");
      env.finish();
    end
    for (int s = 0; s < 2; s++) quiet_satellites.push_back(env.add_satellite(45.0));
    loud_satellites.push_back(env.add_satellite(45.0));
    target = env.add_satellite(45.0);
    for (int a = 0; a < NUM_ANTENNAS; a++) notch_all_units(a, NOTCH_AUTO);
    notch_start(QUIET_CHANNEL, quiet_satellites, 1);
    notch_start(LOUD_CHANNEL, loud_satellites, 0);
    env.write("ACQ_CTRL", 1);
    notch_run(2, 1'b1, "noise");

    // CW of 20 dB J/N on antenna 0 only
    offset_hz = 1000.0e3 + 1.0e3 * real'(env.random.range(0, 100));
    env.read_sample(n);
    on_n = n + 200;
    void'(notch_cw("cw", 20.0, offset_hz, 0, on_n));
    notch_wait_engage(0, 0, on_n, NOTCH_MS, engage);
    env.check(engage >= 0, "unit 0 of antenna 0 engages");
    notch_zero_frequency(0, 0, frequency);
    $display("[%0d] antenna 0 unit 0 zero at %.2f kHz, CW at %.2f kHz", env.cycle, frequency / 1000.0,
             offset_hz / 1000.0);

    // Antenna 0's taps no longer follow the samples sent, antenna 1's still do bit for bit
    env.antenna_known[0] = 1'b0;
    taps_before = env.taps_checked;
    notch_run(2, 1'b1, "interference");
    env.check(env.taps_checked > taps_before, $sformatf("%0d dumps of antenna 1 checked tap for tap under antenna 0's interference",
                                                        env.taps_checked - taps_before));

    // A quiet channel moves into the interference, where its records carry the flag
    move_channel(MOVED_CHANNEL, 0);
    notch_run(3, 1'b1, "after the move");

    // A search on antenna 0 through the interference
    job = job_for_satellite(target, TAG);
    job.antenna = 0;

    // The notch costs about 3 dB at this J/N (the model's cw_20db case), which halves the peak over the noise mean
    // that a clean 45 dB-Hz snapshot gives, so the first threshold is halved too
    job.t1 = 10 * 256;
    job.t2 = 2 * 256;
    env.read_sample(n);
    truth = truth_at(target, 0, n, 0.0);
    job.centre_doppler = int'(truth.doppler_hz / 62.5) + env.random.range(-12, 12);

    // Wait for a whole snapshot after the move. With +overlap_capture the wait counts from antenna 0's last notch
    // event instead, so that the capture overlaps the move and takes about 2 M cycles off a Verilator run
    capture_from = n;
    if (overlap_capture) begin
      foreach (notch_events[i]) if (notch_events[i].antenna == 0) capture_from = notch_events[i].sample;
    end
    $display("[%0d] capturing %0d samples under the interference from sample %0d", env.cycle, SNAPSHOT_SAMPLES,
             capture_from);
    $fflush();
    for (longint waited = n - capture_from; waited < SNAPSHOT_SAMPLES + 2000; waited += NOTCH_MS)
      notch_run(1, 1'b0, "capture");
    centre_snapshot(target, 0, 30, block);
    job.first_block = block;
    job.last_block = block;
    push_job(job);
    forever begin
      next_event(result, 8_000_000);
      if (!result.valid || result.kind != NOTCH_KIND) break;
      env.notch_event((result.channel >> 1) & 1, result.channel & 1, result.gen[0], result.n0);
    end
    true_q = quarter_chips_at(target, 0, result.n0, real'(result.n0_frac) / 256.0);
    truth = truth_at(target, 0, result.n0, 0.5);
    true_bins = truth.doppler_hz / 62.5;
    env.check(result.valid && result.kind == EVENT_RESULT && result.tag == TAG && result.pass, $sformatf(
              "search of antenna 0 passes under the interference: kind %0d tag %0d pass %0d", result.kind, result.tag,
              result.pass));
    env.check(circular_distance(real'(result.code_phase[0]), true_q, real'(QUARTER_CHIPS)) <= 1.0 &&
                  circular_distance(real'(result.code_phase[0]), true_q, real'(QUARTER_CHIPS)) >= -1.0, $sformatf(
              "peak code phase %0d quarter chips, truth %.2f", result.code_phase[0], true_q));
    env.check(real'(result.doppler[0]) - true_bins <= 1.0 && real'(result.doppler[0]) - true_bins >= -1.0, $sformatf(
              "peak Doppler %0d fine bins, truth %.2f", result.doppler[0], true_bins));

    notch_run(1, 1'b0, "after the search");
    env.check(notch_count(1, 0, 1'b1) == 0 && notch_count(1, 1, 1'b1) == 0, "antenna 1 never engages");
    env.read("NOTCH_STATUS", value, 1);
    env.check(!value[env.shift("NOTCH_STATUS_FLAG")], "antenna 1 notch flag clear");
    env.check(env.notch_flag_set > 0, $sformatf("%0d measurement records with the notch flag", env.notch_flag_set));
    foreach (notch_channels[i]) begin
      env.check(!notch_was_lost[notch_channels[i]], $sformatf("channel %0d keeps its track", notch_channels[i]));
    end
    env.finish();
  end
end
