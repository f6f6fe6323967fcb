// PLL lock time from the true rate and a large carrier phase error

if (1) begin : loop_lock_time
  bit selected = kg_tb_test_pkg::picked("loop_lock_time");

  localparam int NUM_TRACKED = 4;
  localparam int RUN_MS = 250;
  localparam int MODEL_TRIALS = 400;
  localparam real CN0_DBHZ = 45.0;

  real phase_errors[NUM_TRACKED] = '{0.2, -0.22, 0.24, -0.17};

  // Index of the first record with PLL lock, or -1
  function automatic int first_pll_lock(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++) if (env.dump_log[ch][i].record.flags[FLAG_PLL_LOCK]) return i;
    return -1;
  endfunction

  // Share of the C/N0 that the PLL prompt sees at the start, with the subcarrier on the code
  function automatic real prompt_share(int ch);
    cplx_t mean[NUM_TAPS];
    cplx_t cov[NUM_TAPS][NUM_TAPS];
    int prompt = FULL_QMBOC ? TAP_QMBOC_P : TAP_PILOT_P;
    tap_geometry_t geometry = env.geometry[ch];
    geometry.subc_offset = 0.0;
    tap_means(geometry, 0.0, 1, 1, FULL_QMBOC, mean);
    tap_covariance(geometry, cov);
    return (mean[prompt].re * mean[prompt].re + mean[prompt].im * mean[prompt].im) / cov[prompt][prompt].re;
  endfunction

  initial if (selected) begin
    automatic int tracked[NUM_TRACKED];
    automatic longint start_at = 300;
    loop_cfg_t settings;

    env.setup("loop_lock_time");
    env.watchdog_cycles = 40_000_000;
    env.reset_dut(10);

    // Start on the true code phase and rate, with the carrier phase off
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 10, 30.0);
    foreach (tracked[i]) begin
      automatic int ch = (i * NUM_CHANNELS) / NUM_TRACKED + 1;
      tracked[i] = ch;
      env.channel[ch].cn0_dbhz = CN0_DBHZ;
      env.channel[ch].doppler_hz = 2500.0 - 1400.0 * i;
      env.channel[ch].doppler_rate = 0.0;
      env.channel[ch].carrier_phase0 = env.rng.uniform();
      env.channel[ch].code_phase0 = 2300.0 * i + 517.25;
      env.start_channel(ch, start_at, 0.0, 0.0, phase_errors[i], 1'b1, settings);
    end

    // Run a fixed span and log every dump
    for (int ms = 10; ms <= RUN_MS; ms += 10) begin
      env.run_until_sample(start_at + longint'(ms) * SAMPLES_PER_MS);
      if (ms % 50 == 0) begin
        foreach (tracked[i]) begin
          automatic int ch = tracked[i];
          env.note($sformatf("%0d ms: channel %0d has %0d dumps, PLL lock at dump %0d", ms, ch,
                             env.dump_log[ch].size(), first_pll_lock(ch)));
        end
      end
    end
    env.drain(100_000);

    // Compare each lock time with the slowest of the model's trials
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      automatic int lock_index = first_pll_lock(ch);
      automatic real share = prompt_share(ch);
      automatic kg_pullin_model model = new(settings, CN0_DBHZ + 10.0 * $log10(share), DEFAULT_APPLY_DELAY);
      automatic kg_loop_rng model_rng = new(env.seed ^ longint'(ch));
      automatic longint bound = 0;
      automatic longint measured;
      automatic int first_interval;
      if (env.dump_log[ch].size() == 0) begin
        env.check(1'b0, $sformatf("channel %0d made no dump", ch));
        continue;
      end
      first_interval = int'(env.dump_log[ch][0].interval);
      for (int trial = 0; trial < MODEL_TRIALS; trial++) begin
        automatic longint samples = model.lock_samples(phase_errors[i], first_interval, RUN_MS, model_rng);
        if (samples < 0) samples = longint'(RUN_MS) * SAMPLES_PER_MS;
        if (samples > bound) bound = samples;
      end
      if (lock_index < 0) begin
        env.note($sformatf("channel %0d: phase error %.2f cycle, no PLL lock, model at most %.1f ms", ch,
                           phase_errors[i], real'(bound) / SAMPLES_PER_MS));
        env.check(1'b0, $sformatf("channel %0d has no PLL lock in %0d ms", ch, RUN_MS));
      end else begin
        measured = env.dump_log[ch][lock_index].sample - start_at;
        env.note($sformatf(
                 "channel %0d: phase error %.2f cycle, prompt share %.3f, PLL lock after %.1f ms, model at most %.1f ms",
                 ch, phase_errors[i], share, real'(measured) / SAMPLES_PER_MS, real'(bound) / SAMPLES_PER_MS));
        env.check(measured <= bound, $sformatf("channel %0d PLL lock after %.1f ms, later than the model's %.1f ms",
                                               ch, real'(measured) / SAMPLES_PER_MS, real'(bound) / SAMPLES_PER_MS));
      end
      env.check(env.first_in_state(ch, TRACK_LOCKED, 0) >= 0, $sformatf(
                "channel %0d did not reach TRACK_LOCKED", ch));
    end
    env.finish();
  end
end
