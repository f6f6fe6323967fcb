// Tracking accuracy at 45 dB-Hz

if (1) begin : loop_jitter
  bit selected = kg_tb_test_pkg::picked("loop_jitter");

  localparam int NUM_TRACKED = 8;
  localparam real RATIO_LIMIT = 1.3;

  int tracked[NUM_TRACKED];
  int lock_index[NUM_TRACKED];

  function automatic int first_locked(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++)
    if (env.dump_log[ch][i].record.track_state == 4'(TRACK_LOCKED)) return i;
    return -1;
  endfunction

  // Standard deviation about the mean of one channel's errors
  function automatic real spread(int ch, int first, int count, bit carrier);
    real sum = 0.0;
    real square = 0.0;
    real value;
    for (int k = first; k < first + count; k++) begin
      value = carrier ? wrap_half(2.0 * env.dump_log[ch][k].carrier_error) / 2.0 : env.dump_log[ch][k].code_error;
      sum += value;
      square += value * value;
    end
    return $sqrt(square / count - (sum / count) * (sum / count));
  endfunction

  initial if (selected) begin
    loop_cfg_t pull_in;
    loop_cfg_t narrow;
    longint start_at;
    int settle;
    int measure;
    int target;
    bit done;
    real pll_sigma;
    real dll_sigma;
    real pll_theory;
    real dll_model;

    env.setup("loop_jitter");
    env.watchdog_cycles = 60_000_000;
    if (!env.read_bounds()) env.finish();
    settle = int'(env.bounds["settle_dumps"]);
    measure = int'(env.bounds["measure_dumps"]);
    pll_theory = env.bounds["pll_sigma_theory_rad"];
    dll_model = env.bounds["dll_sigma_model_chip"];
    for (int i = 0; i < NUM_TRACKED; i++) tracked[i] = (i * (NUM_CHANNELS - 1)) / (NUM_TRACKED - 1);
    env.reset_dut(10);

    // Pull in and track with the model settings, sent again as SETTINGS at lock
    pull_in = env.make_loop_cfg(10.0, 10.0, 2.0, 0.125, 20, 30.0);
    pull_in.dll_k1 = COEF_W'(int'(env.bounds["dll_k1"]));
    pull_in.sll_k1 = COEF_W'(int'(env.bounds["sll_k1"]));
    narrow = pull_in;
    narrow.pll_k1 = COEF_W'(int'(env.bounds["pll_k1"]));
    narrow.pll_k2 = COEF_W'(int'(env.bounds["pll_k2"]));
    narrow.pll_k3 = COEF_W'(int'(env.bounds["pll_k3"]));
    start_at = 200;
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      env.code_spacing[ch] = 8'(int'(env.bounds["code_spacing"]));
      env.subc_spacing[ch] = 8'(int'(env.bounds["subc_spacing"]));
      env.channel[ch].cn0_dbhz = env.bounds["cn0_dbhz"];
      env.channel[ch].doppler_hz = -2000.0 + 500.0 * i;
      env.channel[ch].carrier_phase0 = env.rng.uniform();
      env.channel[ch].code_phase0 = 500.0;
      env.start_channel(ch, start_at, 0.01, 25.0, 0.0, 1'b1, pull_in);
      lock_index[i] = -1;
    end

    // Narrow each channel once it reports lock
    done = 1'b0;
    while (!done && env.sample_now < start_at + 1_500 * SAMPLES_PER_MS) begin
      env.wait_cycles(5_000);
      done = 1'b1;
      foreach (tracked[i]) begin
        if (lock_index[i] < 0) begin
          lock_index[i] = first_locked(tracked[i]);
          if (lock_index[i] >= 0) begin
            env.send_settings(tracked[i], narrow);
            env.note($sformatf(
                     "channel %0d locked at dump %0d, narrowed to Bn %.2f Hz",
                     tracked[i],
                     lock_index[i],
                     env.bounds["pll_bn_hz"]
                     ));
          end
        end
        if (lock_index[i] < 0) done = 1'b0;
      end
    end
    foreach (tracked[i]) env.check(lock_index[i] >= 0, $sformatf("channel %0d did not lock", tracked[i]));

    // Settle and measure
    done = 1'b0;
    while (!done) begin
      env.wait_cycles(20_000);
      done = 1'b1;
      foreach (tracked[i]) begin
        target = lock_index[i] + 1 + settle + measure;
        if (lock_index[i] >= 0 && env.dump_log[tracked[i]].size() < target) done = 1'b0;
      end
    end
    env.drain(100_000);

    pll_sigma = 0.0;
    dll_sigma = 0.0;
    foreach (tracked[i]) begin
      automatic int  first = lock_index[i] + 1 + settle;
      automatic real pll_one = 2.0 * PI * spread(tracked[i], first, measure, 1'b1);
      automatic real dll_one = spread(tracked[i], first, measure, 1'b0);
      env.note($sformatf(
               "channel %0d: PLL %.5f rad, DLL %.5f chip over %0d dumps", tracked[i], pll_one, dll_one, measure));
      pll_sigma += pll_one / NUM_TRACKED;
      dll_sigma += dll_one / NUM_TRACKED;
    end
    env.note($sformatf(
             "PLL jitter %.5f rad, theory %.5f rad, ratio %.3f (limit %.1f)",
             pll_sigma,
             pll_theory,
             pll_sigma / pll_theory,
             RATIO_LIMIT
             ));
    env.note($sformatf(
             "DLL jitter %.6f chip, floating-point model %.6f chip, ratio %.3f (limit %.1f)",
             dll_sigma,
             dll_model,
             dll_sigma / dll_model,
             RATIO_LIMIT
             ));
    env.check(pll_sigma <= RATIO_LIMIT * pll_theory, "PLL jitter above 1.3 x linearized theory");
    env.check(dll_sigma <= RATIO_LIMIT * dll_model, "DLL jitter above 1.3 x the floating-point model");
    env.finish();
  end
end
