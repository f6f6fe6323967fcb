// A CW under pulses that the blanker removes

if (1) begin : top_notch_pulses
  bit selected = kg_tb_test_pkg::picked("top_notch_pulses") || kg_tb_test_pkg::picked("top_notch_pulses_long");

  localparam longint PULSE_PERIOD = 410;
  localparam longint PULSE_WIDTH = 41;
  localparam int SHORT_MS = 3;
  localparam int LOCK_MS = 250;
  localparam int SETTLE_MS = 5;
  localparam int BASELINE_MS = REAL_IF_INPUT ? 200 : 80;
  localparam int WINDOW_MS = REAL_IF_INPUT ? 600 : 200;
  localparam int PROBES = NUM_CHANNELS - 2;

  initial if (selected) begin
    automatic bit long_run = kg_tb_test_pkg::picked("top_notch_pulses_long");
    automatic real bound_hz = notch_frequency_bound(20.0);
    automatic int satellites[$];
    automatic string case_name = "cw_pulsed";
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
    automatic real offset_hz;
    automatic real frequency;
    automatic int engage;
    automatic longint n;
    automatic longint on_n;
    automatic logic [31:0] value;
    automatic logic [31:0] blanked;

    notch_bring_up(kg_tb_test_pkg::test_name(), long_run ? 64'd400_000_000 : 64'd8_000_000);
    for (int s = 0; s < 2; s++) satellites.push_back(env.add_satellite(45.0));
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
      notch_run(2, 1'b1, "baseline");
    end

    // Pulses of 1 us at 10 % well over full scale, blanked above level 14, and a CW of 20 dB J/N, as in the model's
    // C/N0 case
    env.read_sample(n);
    on_n = n + 200;
    env.generator.pulse_period = PULSE_PERIOD;
    env.generator.pulse_width = PULSE_WIDTH;
    env.generator.pulse_levels = '{30.0};
    env.write("FE_BLANK", 14 << env.shift("FE_BLANK_THRESHOLD"), 0);
    env.read("FE_CTRL", value, 0);
    value[env.shift("FE_CTRL_BLANK_ENABLE")] = 1'b1;
    env.write("FE_CTRL", value, 0);
    offset_hz = 700.0e3;
    void'(notch_cw("cw", 20.0, offset_hz, 0, on_n));

    notch_wait_engage(0, 0, on_n, NOTCH_MS, engage);
    env.check(engage >= 0, "unit 0 engages through the pulses");
    if (engage >= 0) begin
      env.check(notch_events[engage].sample - on_n <= NOTCH_MS, $sformatf(
                "engage %0d samples after the CW", notch_events[engage].sample - on_n));
      notch_zero_frequency(0, 0, frequency);
      $display("[%0d] unit 0 zero at %.2f kHz, CW at %.2f kHz", env.cycle, frequency / 1000.0, offset_hz / 1000.0);
      env.check(notch_distance(frequency, offset_hz) < bound_hz, $sformatf(
                "zero within %.2f kHz of the CW under pulses", bound_hz / 1000.0));
    end
    if (long_run) begin
      notch_settle(on_n, settle_ms);
      env.read_sample(after_from);
      notch_run(after_ms, 1'b0, "interference");
    end else begin
      notch_run(SHORT_MS, 1'b0, "interference");
    end
    env.read("FE_BLANK_COUNT", blanked, 0);
    $display("[%0d] %0d samples blanked", env.cycle, blanked);
    env.check(blanked > 0, $sformatf("the blanker removed %0d samples", blanked));
    env.check(notch_count(0, 0, 1'b0) == 0, "unit 0 stays engaged across the blanked samples");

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
    env.finish();
  end
end
