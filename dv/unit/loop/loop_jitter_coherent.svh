// PLL jitter at 45 dB-Hz with 20 ms and 100 ms coherent integration

if (1) begin : loop_jitter_coherent
  bit selected = kg_tb_test_pkg::picked("loop_jitter_coherent");

  localparam int NUM_TRACKED = 8;
  // A 0.5 Hz loop rings for seconds after the switch, so the 100 ms channels settle and measure longer
  function automatic int settle_dumps(int index);
    return (index % 2 == 0) ? 300 : 1500;
  endfunction

  function automatic int measure_dumps(int index);
    return (index % 2 == 0) ? 300 : 1500;
  endfunction
  localparam real RATIO_LIMIT = 1.3;

  int tracked[NUM_TRACKED];
  int narrowed_at[NUM_TRACKED];
  int stage[NUM_TRACKED];

  function automatic int first_synced(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++)
    if (env.dump_log[ch][i].record.flags[FLAG_SEC_SYNC]) return i;
    return -1;
  endfunction

  // Spread of the carrier error about its mean, folded to a half cycle
  function automatic real spread(int ch, int first, int count);
    real sum = 0.0;
    real square = 0.0;
    real value;
    for (int k = first; k < first + count; k++) begin
      value = wrap_half(2.0 * env.dump_log[ch][k].carrier_error) / 2.0;
      sum += value;
      square += value * value;
    end
    return $sqrt(square / count - (sum / count) * (sum / count));
  endfunction

  initial if (selected) begin
    automatic longint start_at = 300;
    automatic bit done;
    real sigma[2];
    real theory[2];
    real theory_20ms;
    real theory_100ms;
    loop_cfg_t settings;
    loop_cfg_t coherent;

    sigma[0] = 0.0;
    sigma[1] = 0.0;
    env.setup("loop_jitter_coherent");
    env.watchdog_cycles = 800_000_000;
    if (!env.read_bounds()) env.finish();
    theory_20ms = env.bounds["coh20_sigma_theory_rad"];
    theory_100ms = env.bounds["coh100_sigma_theory_rad"];
    theory[0] = theory_20ms;
    theory[1] = theory_100ms;
    env.cfg.sync_enable = 1'b1;
    env.cfg.sync_signs = 8'd32;
    env.cfg.sync_threshold = 8'd28;
    env.cfg.sync_margin = 8'd6;
    for (int i = 0; i < NUM_TRACKED; i++) tracked[i] = (i * (NUM_CHANNELS - 1)) / (NUM_TRACKED - 1);
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      env.channel[ch].cn0_dbhz = env.bounds["cn0_dbhz"];
      env.channel[ch].doppler_hz = -1500.0 + 400.0 * i;
      env.channel[ch].doppler_rate = 0.0;
      env.channel[ch].carrier_phase0 = env.rng.uniform();
      env.channel[ch].code_phase0 = 800.0 + 100.0 * i;
      env.start_channel(ch, start_at, 0.01, 2.0, 0.0, 1'b1, settings);
      narrowed_at[i] = -1;
      stage[i] = 0;
    end

    // Every channel goes to 20 ms at 4 Hz once synchronized, and odd ones on to 100 ms at 0.5 Hz after 300 dumps
    done = 1'b0;
    while (!done && env.sample_now < start_at + 40_000 * SAMPLES_PER_MS) begin
      env.wait_cycles(20_000);
      done = 1'b1;
      foreach (tracked[i]) begin
        automatic int ch = tracked[i];
        if (stage[i] == 0 && first_synced(ch) >= 0) begin
          coherent = settings;
          coherent.coherent_epochs = 4'd2;
          coherent.pll_k1 = COEF_W'(int'(env.bounds["coh20_pll_k1"]));
          coherent.pll_k2 = COEF_W'(int'(env.bounds["coh20_pll_k2"]));
          coherent.pll_k3 = COEF_W'(int'(env.bounds["coh20_pll_k3"]));
          env.send_settings(ch, coherent);
          stage[i] = 1;
          narrowed_at[i] = env.dump_log[ch].size();
          env.note($sformatf("channel %0d synchronized, 20 ms coherent", ch));
        end else if (stage[i] == 1 && i % 2 == 1 && env.dump_log[ch].size() >= narrowed_at[i] + 300) begin
          coherent = settings;
          coherent.coherent_epochs = 4'd10;
          coherent.pll_k1 = COEF_W'(int'(env.bounds["coh100_pll_k1"]));
          coherent.pll_k2 = COEF_W'(int'(env.bounds["coh100_pll_k2"]));
          coherent.pll_k3 = COEF_W'(int'(env.bounds["coh100_pll_k3"]));
          env.send_settings(ch, coherent);
          stage[i] = 2;
          narrowed_at[i] = env.dump_log[ch].size();
          env.note($sformatf("channel %0d on to 100 ms coherent", ch));
        end
        if (stage[i] != ((i % 2 == 0) ? 1 : 2) ||
            env.dump_log[ch].size() < narrowed_at[i] + settle_dumps(i) + measure_dumps(i))
          done = 1'b0;
      end
    end
    env.drain(200_000);

    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      automatic real one;
      env.check(stage[i] == ((i % 2 == 0) ? 1 : 2), $sformatf("channel %0d did not reach its coherent mode", ch));
      if (narrowed_at[i] < 0 || env.dump_log[ch].size() < narrowed_at[i] + settle_dumps(i) + measure_dumps(i)) begin
        env.check(1'b0, $sformatf("channel %0d has too few dumps to measure", ch));
        continue;
      end
      one = 2.0 * PI * spread(ch, narrowed_at[i] + settle_dumps(i), measure_dumps(i));
      env.note($sformatf("channel %0d: PLL %.5f rad over %0d dumps with %0d ms coherent", ch, one, measure_dumps(i),
                         (i % 2 == 0) ? 20 : 100));
      sigma[i%2] += one / (NUM_TRACKED / 2);
    end
    for (int k = 0; k < 2; k++) begin
      env.note($sformatf("PLL jitter with %0d ms coherent: %.5f rad, theory %.5f rad, ratio %.3f (limit %.1f)",
                         (k == 0) ? 20 : 100, sigma[k], theory[k], sigma[k] / theory[k], RATIO_LIMIT));
      env.check(sigma[k] <= RATIO_LIMIT * theory[k], $sformatf(
                "PLL jitter with %0d ms coherent above 1.3 x linearized theory", (k == 0) ? 20 : 100));
    end
    env.finish();
  end
end
