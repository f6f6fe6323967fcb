// A CW swept at the specification's limit of 500 kHz/ms

if (1) begin : top_notch_sweep
  bit selected = kg_tb_test_pkg::picked("top_notch_sweep") || kg_tb_test_pkg::picked("top_notch_sweep_long");

  localparam real RATE_KHZ_MS = 400.0;
  localparam real JN_DB = 30.0;
  localparam real START_HZ = -700.0e3;
  localparam int SHORT_MS = 3;
  localparam int LONG_SWEEPS = 10;
  localparam int READS_PER_MS = 40;

  // Mean gain code of the requantizer over a millisecond, with the zero's worst distance from the CW meanwhile
  task automatic watch(kg_interferer cw, output real mean_gain, output real worst_hz);
    longint n;
    bit flag;
    int gain;
    int clips;
    notch_unit_t unit;
    real sum = 0.0;
    worst_hz = 0.0;
    for (int r = 0; r < READS_PER_MS; r++) begin
      env.samples(NOTCH_MS / READS_PER_MS);
      env.read_sample(n);
      notch_read_output(0, flag, gain, clips);
      notch_read_unit(0, 0, unit);
      sum += real'(gain);
      begin
        automatic real distance = notch_distance(unit.frequency_hz, cw.frequency_hz(n + env.antenna_offset[0],
                                                                                    real'(SAMPLE_RATE_HZ)));
        if (distance > worst_hz) worst_hz = distance;
      end
    end
    mean_gain = sum / real'(READS_PER_MS);
    notch_poll_events();
    notch_scan();
    env.drain(1'b0);
  endtask

  initial if (selected) begin
    automatic bit long_run = kg_tb_test_pkg::picked("top_notch_sweep_long");
    automatic int sweeps = long_run ? LONG_SWEEPS : 1;
    automatic real span_ms = 1.5e6 / (RATE_KHZ_MS * 1.0e3);
    automatic int satellites[$];
    automatic kg_interferer cw;
    automatic real static_gain;
    automatic real swept_gain;
    automatic real worst;
    automatic int engage;
    automatic longint n;
    automatic longint on_n;

    notch_bring_up(kg_tb_test_pkg::test_name(), 64'd8_000_000 + longint'(sweeps * SHORT_MS + 4) * NOTCH_MS *
                   CYCLES_PER_SAMPLE * 2);
    for (int s = 0; s < 2; s++) satellites.push_back(env.add_satellite(45.0));
    notch_all_units(0, NOTCH_AUTO);
    notch_start(0, satellites, 0);
    notch_run(1, 1'b1, "noise");

    // Static CW of 30 dB J/N, the output power at rest as the reference
    env.read_sample(n);
    on_n = n + 200;
    cw = notch_cw("swept", JN_DB, START_HZ, 0, on_n);
    notch_wait_engage(0, 0, on_n, NOTCH_MS, engage);
    env.check(engage >= 0, "unit 0 engages on the CW");
    watch(cw, static_gain, worst);
    $display("[%0d] static CW: gain code %.2f, zero at most %.2f kHz away", env.cycle, static_gain, worst / 1000.0);

    // Sweep up 1.5 MHz through the main lobe and back down, each way at the rate
    for (int s = 0; s < 2 * sweeps; s++) begin
      automatic real rate = (s % 2 == 0) ? RATE_KHZ_MS : -RATE_KHZ_MS;
      automatic real sum = 0.0;
      automatic int count = 0;
      automatic longint k;
      automatic real now_hz;
      automatic real now_cycles;

      // Restart the sweep from the CW's frequency and phase now, so the phase stays continuous
      env.read_sample(n);
      k = env.edges(0) + 1;
      now_hz = cw.frequency_hz(k, real'(SAMPLE_RATE_HZ));
      now_cycles = cw.cycles(k, real'(SAMPLE_RATE_HZ));
      cw.offset_hz = now_hz;
      cw.phase0 = now_cycles - now_hz / real'(SAMPLE_RATE_HZ) * real'(k);
      cw.set_sweep(rate, k);
      $display("[%0d] sweep %0d from %.1f kHz at %.0f kHz/ms", env.cycle, s, cw.offset_hz / 1000.0, rate);
      for (int ms = 0; ms < int'(span_ms); ms++) begin
        automatic real gain;
        watch(cw, gain, worst);
        sum += gain;
        count++;
        $display("[%0d] CW at %.1f kHz: gain code %.2f, zero at most %.2f kHz away", env.cycle,
                 cw.frequency_hz(n + env.antenna_offset[0] + longint'(ms + 1) * NOTCH_MS, real'(SAMPLE_RATE_HZ)) /
                 1000.0, gain, worst / 1000.0);
      end
      swept_gain = sum / real'(count);

      // 3 dB more output power is eight codes less gain
      env.check(static_gain - swept_gain <= 8.0, $sformatf(
                "sweep %0d: gain code %.2f against %.2f static, output power %.2f dB above, at most 3 dB", s,
                swept_gain, static_gain, (static_gain - swept_gain) * 3.0103 / 8.0));
    end
    env.check(notch_count(0, 0, 1'b0) == 0, "unit 0 stays engaged through the sweeps");
    foreach (notch_channels[i]) begin
      env.check(!notch_was_lost[notch_channels[i]], $sformatf("channel %0d keeps its track", notch_channels[i]));
    end
    env.finish();
  end
end
