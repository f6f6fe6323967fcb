// Two interferers at different offsets, one unit on each

if (1) begin : top_notch_two
  bit selected = kg_tb_test_pkg::picked("top_notch_two") || kg_tb_test_pkg::picked("top_notch_two_long");

  localparam int SHORT_MS = 3;
  localparam int LOCK_MS = 250;
  localparam int SETTLE_MS = 5;
  localparam int BASELINE_MS = REAL_IF_INPUT ? 200 : 80;
  localparam int WINDOW_MS = REAL_IF_INPUT ? 600 : 200;
  localparam int PROBES = NUM_CHANNELS - 2;

  initial if (selected) begin
    automatic bit long_run = kg_tb_test_pkg::picked("top_notch_two_long");
    // The performance table bounds the error for a single CW only. With two, the leader adapts on both tones, so a
    // zero counts as on an interferer when the interferer lies inside the notch's half-width, 2^-a fs / 2 pi
    automatic real bound_hz = real'(SAMPLE_RATE_HZ) / 64.0 / KG_TWO_PI;
    automatic int satellites[$];
    automatic real offsets[2];
    automatic real frequency[2];
    automatic string case_name = REAL_IF_INPUT ? "two_cw_dc" : "two_cw";
    automatic int baseline_ms = BASELINE_MS;
    automatic int window_ms = WINDOW_MS;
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
    automatic int engage[2];
    automatic int nearest[2];
    automatic longint n;
    automatic longint on_n;
    automatic logic [31:0] value;

    notch_bring_up(kg_tb_test_pkg::test_name(), long_run ? 64'd400_000_000 : 64'd8_000_000);
    for (int s = 0; s < 2; s++) satellites.push_back(env.add_satellite(45.0));

    // The lite ADC's offset, which the DC removal ahead of the mix takes out
    if (REAL_IF_INPUT) begin
      env.u_source0.quantizer.offset_levels[0] = 0.3;
      env.read("FE_CTRL", value, 0);
      value[env.shift("FE_CTRL_DC_ENABLE")] = 1'b1;
      value = (value & ~(32'hF << env.shift("FE_CTRL_DC_SHIFT"))) | (32'd10 << env.shift("FE_CTRL_DC_SHIFT"));
      env.write("FE_CTRL", value, 0);
      $display("[%0d] ADC offset 0.3 level, DC removal on", env.cycle);
    end
    void'($value$plusargs("baseline_ms=%d", baseline_ms));
    void'($value$plusargs("window_ms=%d", window_ms));
    void'($value$plusargs("settle_ms=%d", settle_ms));
    void'($value$plusargs("probes=%d", probes));
    notch_all_units(0, NOTCH_AUTO);
    env.read_sample(start_n);
    if (long_run) begin
      notch_start_probed(satellites, 0, probes);
      void'(notch_model_figure(case_name, 1'b0, figure));
      after_ms = notch_after_ms(figure, baseline_ms, window_ms);
      notch_lock_wait(LOCK_MS, start_n);
      env.read_sample(before_from);
      notch_run(baseline_ms / 2, 1'b0, "baseline");
      env.read_sample(before_to);
      after_ms = notch_probe_limit(start_n, before_to, 2 * settle_ms + baseline_ms / 2 + 2, after_ms);
      $display("%s: windows of %0d ms before and %0d ms after the interference, settle %0d ms, %0d probes",
               kg_tb_test_pkg::test_name(), baseline_ms, after_ms, settle_ms, probes);
    end else begin
      notch_start(0, satellites, 0);
      notch_run(2, !REAL_IF_INPUT, "baseline");
    end
    env.check(notch_events.size() == 0, $sformatf("%0d notch events before the interferers", notch_events.size()));

    // Two CWs on either side of the centre, as in the model's C/N0 case
    offsets[0] = REAL_IF_INPUT ? 400.0e3 : 300.0e3;
    offsets[1] = REAL_IF_INPUT ? -1100.0e3 : -1200.0e3;
    env.read_sample(n);
    on_n = n + 200;
    void'(notch_cw("first", REAL_IF_INPUT ? 15.0 : 20.0, offsets[0], 0, on_n));
    void'(notch_cw("second", REAL_IF_INPUT ? 20.0 : 25.0, offsets[1], 0, on_n));

    // Unit 0 engages first, unit 1 adapts only while unit 0 notches
    notch_wait_engage(0, 0, on_n, NOTCH_MS, engage[0]);
    env.check(engage[0] >= 0, "unit 0 engages on the two interferers");
    notch_wait_engage(0, 1, on_n, 2 * NOTCH_MS, engage[1]);
    env.check(engage[1] >= 0, "unit 1 engages on the other interferer");
    if (engage[0] >= 0 && engage[1] >= 0) begin
      env.check(notch_events[engage[1]].sample >= notch_events[engage[0]].sample, $sformatf(
                "unit 1 engages at %0d, not before unit 0 at %0d", notch_events[engage[1]].sample,
                notch_events[engage[0]].sample));
      for (int u = 0; u < 2; u++) begin
        automatic real distance[2];
        notch_zero_frequency(0, u, frequency[u]);
        foreach (offsets[j]) distance[j] = notch_distance(frequency[u], offsets[j]);
        nearest[u] = distance[0] <= distance[1] ? 0 : 1;
        $display("[%0d] unit %0d zero at %.2f kHz, %.2f kHz from interferer %0d at %.2f kHz", env.cycle, u,
                 frequency[u] / 1000.0, distance[nearest[u]] / 1000.0, nearest[u], offsets[nearest[u]] / 1000.0);
        env.check(distance[nearest[u]] < bound_hz, $sformatf("unit %0d zero within %.2f kHz of an interferer", u,
                                                             bound_hz / 1000.0));
      end
      env.check(nearest[0] != nearest[1], "each unit on its own interferer");
    end

    if (long_run) begin
      notch_settle(on_n, settle_ms);
      env.read_sample(after_from);
      notch_run(after_ms, 1'b0, "interference");
    end else begin
      notch_run(SHORT_MS, 1'b0, "interference");
    end
    env.check(notch_count(0, 0, 1'b0) == 0 && notch_count(0, 1, 1'b0) == 0, "both units stay engaged");

    // Second baseline without the interference, then the loss against the model
    if (long_run) begin
      notch_second_baseline(baseline_ms / 2, settle_ms, again_from, again_to);
      notch_run(1, 1'b0, "records");
      notch_loss_check(case_name, 1'b0, notch_span(before_from, before_to, again_from, again_to), on_n, notch_span(
                       after_from, after_from + after_ms * NOTCH_MS));
    end
    foreach (notch_channels[i]) begin
      env.check(!notch_was_lost[notch_channels[i]], $sformatf("channel %0d keeps its track", notch_channels[i]));
    end
    env.check(notch_lost_events == 0, $sformatf("%0d loss-of-lock events", notch_lost_events));
    env.finish();
  end
end
