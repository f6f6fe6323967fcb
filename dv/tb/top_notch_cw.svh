// One CW in the main lobe, notch off and in auto

if (1) begin : top_notch_cw
  string names[7] = '{
      "top_notch_cw",
      "top_notch_cw_20",
      "top_notch_cw_30",
      "top_notch_cw_long",
      "top_notch_cw_20_long",
      "top_notch_cw_30_long",
      "top_notch_cw_off"
  };
  bit selected = kg_tb_test_pkg::test_name() inside {names};

  localparam int SHORT_PRE_MS = 2;
  localparam int SHORT_POST_MS = 3;
  localparam int LOCK_MS = 250;
  localparam int SETTLE_MS = 5;
  localparam int BASELINE_MS = REAL_IF_INPUT ? 200 : 80;
  localparam int WINDOW_MS = REAL_IF_INPUT ? 600 : 200;
  localparam int PROBES = NUM_CHANNELS - 2;

  initial if (selected) begin
    automatic string name = kg_tb_test_pkg::test_name();
    automatic real jn_db = 10.0;
    automatic bit long_run = $test$plusargs("long");
    automatic bit notch_off = $test$plusargs("notch_off");
    automatic real bound_hz;
    automatic int window_ms = WINDOW_MS;
    automatic int baseline_ms = BASELINE_MS;
    automatic int lock_ms = LOCK_MS;
    automatic int settle_ms = SETTLE_MS;
    automatic int probes = PROBES;
    automatic int after_ms;
    automatic real figure;
    automatic longint start_n;
    automatic longint before_from;
    automatic longint before_to;
    automatic longint after_from;
    automatic longint again_from;
    automatic longint again_to;
    automatic int satellites[$];
    automatic real prompt_before[MAX_CHANNELS];
    automatic real offset_hz;
    automatic longint n;
    automatic longint on_n;
    automatic int engage;
    automatic notch_unit_t unit;
    automatic logic [31:0] value;
    automatic kg_interferer cw;
    automatic bit flag;
    automatic int gain;
    automatic int clips;

    void'($value$plusargs("jn_db=%f", jn_db));
    bound_hz = notch_frequency_bound(jn_db);
    void'($value$plusargs("window_ms=%d", window_ms));
    void'($value$plusargs("baseline_ms=%d", baseline_ms));
    void'($value$plusargs("lock_ms=%d", lock_ms));
    void'($value$plusargs("settle_ms=%d", settle_ms));
    void'($value$plusargs("probes=%d", probes));
    notch_bring_up(name, long_run ? 64'd400_000_000 : 64'd8_000_000);
    for (int s = 0; s < 2; s++) satellites.push_back(env.add_satellite(45.0));
    $display("%s: J/N %.0f dB, notch %s, %s run", name, jn_db, notch_off ? "off" : "auto", long_run ? "long" : "short");

    // Notch in auto on the antenna of the channels
    if (!notch_off) notch_all_units(0, NOTCH_AUTO);
    env.read_sample(start_n);
    if (long_run) notch_start_probed(satellites, 0, probes);
    else notch_start(0, satellites, 0);

    // Channels track without interference; noise alone engages nothing, so the taps match the samples sent
    if (long_run) begin
      void'(notch_model_figure($sformatf("cw_%0ddb", int'(jn_db)), notch_off, figure));
      after_ms = notch_after_ms(notch_off ? 0.0 : figure, baseline_ms, window_ms);
      notch_lock_wait(lock_ms, start_n);
      env.read_sample(before_from);
      notch_window(1'b1);
      notch_run(notch_off ? baseline_ms : baseline_ms / 2, 1'b0, "baseline");
      env.read_sample(before_to);
      after_ms = notch_probe_limit(start_n, before_to, 2 * settle_ms + baseline_ms / 2 + 2, after_ms);
      $display("%s: windows of %0d ms before and %0d ms after the CW, settle %0d ms, %0d probes", name, baseline_ms,
               after_ms, settle_ms, probes);
    end else begin
      notch_window(1'b1);
      notch_run(SHORT_PRE_MS, 1'b1, "baseline");
    end
    notch_window(1'b0);
    foreach (notch_channels[i]) prompt_before[notch_channels[i]] = notch_prompt_mean(notch_channels[i]);
    env.check(notch_events.size() == 0, $sformatf("%0d notch events on noise alone", notch_events.size()));

    // CW inside the BOC(1,1) main lobe, where the model's C/N0 case puts it
    offset_hz = 500.0e3;
    env.read_sample(n);
    on_n = n + 200;
    cw = notch_cw("cw", jn_db, offset_hz, 0, on_n);
    env.samples(200);

    // Engage within a millisecond of the CW
    if (!notch_off) begin
      for (int step = 0; step < 15 && notch_find(0, 0, 1'b1) < 0; step++) begin
        env.samples(NOTCH_MS / 10);
        notch_poll_events();
      end
      engage = notch_find(0, 0, 1'b1);
      env.check(engage >= 0, "unit 0 of antenna 0 engages");
      if (engage >= 0) begin
        automatic longint delay = notch_events[engage].sample - on_n;
        $display("[%0d] unit 0 engaged %0d samples (%.3f ms) after the CW", env.cycle, delay,
                 real'(delay) / real'(NOTCH_MS));
        env.check(delay > 0 && delay <= NOTCH_MS, $sformatf("engage %0d samples after the CW, at most %0d", delay,
                                                             NOTCH_MS));
      end
      env.read("IRQ_STATUS", value);
      env.check(value[env.shift("IRQ_STATUS_NOTCH")], $sformatf("IRQ_STATUS.NOTCH set, %h", value));

      // Zero on the CW, averaged over eight readings
      begin
        automatic real sum_i = 0.0;
        automatic real sum_q = 0.0;
        automatic real frequency;
        automatic real error;
        for (int r = 0; r < 8; r++) begin
          notch_read_unit(0, 0, unit);
          sum_i += real'(unit.z_i);
          sum_q += real'(unit.z_q);
          env.samples(NOTCH_MS / 40);
        end
        frequency = $atan2(sum_q, sum_i) * real'(SAMPLE_RATE_HZ) / KG_TWO_PI;
        error = notch_wrap_hz(frequency - offset_hz);
        $display("[%0d] unit 0 zero at %.2f kHz, radius %.4f, error %.2f kHz", env.cycle, frequency / 1000.0,
                 unit.radius, error / 1000.0);
        env.check(error < bound_hz && error > -bound_hz, $sformatf(
                  "zero %.3f kHz from the CW at %.2f kHz, bound %.3f kHz", error / 1000.0, offset_hz / 1000.0,
                  bound_hz / 1000.0));
        env.check(unit.notching && unit.engage_count == 1 && !unit.xf_limit, $sformatf(
                  "unit 0 notching %0d, engage count %0d, xf limit %0d", unit.notching, unit.engage_count,
                  unit.xf_limit));
      end
      notch_read_output(0, flag, gain, clips);
      $display("[%0d] antenna 0 output: flag %0d, gain code %0d, clip count %0d", env.cycle, flag, gain, clips);
      env.check(flag, "antenna 0 notch flag set while notching");
    end else begin
      env.samples(NOTCH_MS);
      notch_poll_events();
    end

    // Channels run on the notched samples
    if (long_run) begin
      notch_settle(on_n, settle_ms);
      env.read_sample(after_from);
      notch_window(1'b1);
      notch_run(after_ms, 1'b0, "interference");
    end else begin
      notch_window(1'b1);
      notch_run(SHORT_POST_MS, 1'b0, "interference");
    end
    notch_window(1'b0);
    notch_check_second(0, bound_hz);
    env.check(notch_count(0, 0, 1'b0) == 0, "unit 0 stays engaged while the CW lasts");
    foreach (notch_channels[i]) begin
      automatic int c = notch_channels[i];
      automatic real prompt_db = 20.0 * $log10(notch_prompt_mean(c) / prompt_before[c]);
      $display("[%0d] channel %0d: prompt magnitude %.2f dB against the baseline, state %0d", env.cycle, c, prompt_db,
               notch_state[c]);
    end

    // Second baseline without the CW, then the loss against the model. Without the notch every channel loses lock
    // or more than 10 dB of C/N0, which shows that the case is real, and a second baseline would find it lost
    if (long_run) begin
      again_from = 0;
      again_to   = 0;
      if (!notch_off) notch_second_baseline(baseline_ms / 2, settle_ms, again_from, again_to);
      notch_run(1, 1'b0, "records");
      notch_loss_check($sformatf("cw_%0ddb", int'(jn_db)), notch_off, notch_span(before_from, before_to, again_from,
                                                                                 again_to), on_n, notch_span(
                       after_from, after_from + after_ms * NOTCH_MS));
    end
    if (notch_off) begin
      env.check(notch_events.size() == 0, "no notch event with the notch off");
    end else begin
      foreach (notch_channels[i]) begin
        automatic int c = notch_channels[i];
        env.check(!notch_was_lost[c] && notch_state[c] != TRACK_LOST, $sformatf(
                  "channel %0d keeps its track with the notch", c));
      end
      env.check(notch_lost_events == 0, $sformatf("%0d loss-of-lock events", notch_lost_events));
    end
    env.check(env.notch_flag_set > 0 || notch_off, $sformatf("%0d measurement records with the notch flag",
                                                             env.notch_flag_set));

    // No update is late. Without the notch a channel that loses lock is restarted, and its last update before the
    // restart can arrive stale
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      automatic int late;
      automatic int stale;
      env.read("LANE_COUNTS", value, lane);
      late  = int'(value >> env.shift("LANE_COUNTS_LATE")) & 32'hFFFF;
      stale = int'(value >> env.shift("LANE_COUNTS_STALE")) & 32'hFFFF;
      env.check(late == 0 && (stale == 0 || (notch_off && stale <= notch_lost_events)), $sformatf(
                "lane %0d: %0d late and %0d stale updates, %0d channels lost", lane, late, stale, notch_lost_events));
    end
    env.finish();
  end
end
