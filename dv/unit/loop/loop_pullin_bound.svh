// Lock time over the handoff's start range

if (1) begin : loop_pullin_bound
  bit selected = kg_tb_test_pkg::picked("loop_pullin_bound");

  localparam int STARTS = 24;
  localparam int PER_ROUND = 12;
  localparam int BOUND_MS = 100;
  localparam int HOLD_MS = 200;
  localparam real CN0_DBHZ = 45.0;
  localparam real FINE_BIN_HZ = 62.5;
  localparam real QUARTER_CHIP = 0.25;

  real doppler_errors[STARTS];
  real code_errors[STARTS];
  real phase_errors[STARTS];

  // Index of the first record in TRACK_LOCKED with PLL lock, or -1
  function automatic int first_lock(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++) begin
      if (env.dump_log[ch][i].record.track_state == 4'(TRACK_LOCKED) && env.dump_log[ch][i].record.flags[FLAG_PLL_LOCK])
        return i;
    end
    return -1;
  endfunction

  // Handoff settings, or bandwidths from the command line
  function automatic loop_cfg_t settings();
    real pll_hz;
    real fll_hz;
    real dll_hz;
    if ($value$plusargs("pll_hz=%f", pll_hz) && $value$plusargs("fll_hz=%f", fll_hz) &&
        $value$plusargs("dll_hz=%f", dll_hz)) begin
      env.note($sformatf("bandwidths from the command line: PLL %.1f Hz, FLL %.1f Hz, DLL %.2f Hz", pll_hz, fll_hz,
                         dll_hz));
      begin
        automatic loop_cfg_t wanted = env.make_loop_cfg(pll_hz, fll_hz, dll_hz, 0.125, 10, 30.0);
        int fll_k2;
        int sll_k1;
        if ($value$plusargs("fll_k2=%d", fll_k2)) wanted.fll_k2 = COEF_W'(fll_k2);
        if ($value$plusargs("sll_k1=%d", sll_k1)) wanted.sll_k1 = COEF_W'(sll_k1);
        return wanted;
      end
    end
    return kg_csr_pkg::HANDOFF_LOOP_DEFAULT;
  endfunction

  initial if (selected) begin
    automatic longint worst = -1;
    automatic int worst_start = -1;
    loop_cfg_t handoff;

    env.setup("loop_pullin_bound");
    env.watchdog_cycles = 400_000_000;
    env.reset_dut(10);
    handoff = settings();
    if (!$test$plusargs("no_schedule")) env.pullin_cfg = kg_csr_pkg::PULLIN_DEFAULT;
    begin
      int value;
      if ($value$plusargs("pullin_dumps=%d", value)) env.pullin_cfg.dumps = 8'(value);
      if ($value$plusargs("pullin_shift=%d", value)) env.pullin_cfg.shift = 2'(value);
      if ($value$plusargs("pullin_dll_shift=%d", value)) env.pullin_cfg.dll_shift = 3'(value);
      if ($value$plusargs("pullin_sll_shift=%d", value)) env.pullin_cfg.sll_shift = 2'(value);
    end
    env.note($sformatf("pull-in schedule: %0d dumps, PLL at 2^%0d, DLL at 2^%0d, SLL at 2^%0d", env.pullin_cfg.dumps,
                       env.pullin_cfg.shift, env.pullin_cfg.dll_shift, env.pullin_cfg.sll_shift));
    env.note($sformatf("settings: pll %0d %0d %0d, fll %0d %0d, dll %0d, sll %0d, lock count %0d", handoff.pll_k1,
                       handoff.pll_k2, handoff.pll_k3, handoff.fll_k1, handoff.fll_k2, handoff.dll_k1, handoff.sll_k1,
                       handoff.lock_count));

    // Spread the starts over both ends of the Doppler and code range
    for (int k = 0; k < STARTS; k++) begin
      doppler_errors[k] = -FINE_BIN_HZ + 2.0 * FINE_BIN_HZ * real'(k) / real'(STARTS - 1);
      code_errors[k] = -QUARTER_CHIP + 2.0 * QUARTER_CHIP * real'((k * 5) % STARTS) / real'(STARTS - 1);
      phase_errors[k] = env.rng.uniform() - 0.5;
    end

    for (int first = 0; first < STARTS; first += PER_ROUND) begin
      automatic longint start_at = env.sample_now + 2 * SAMPLES_PER_MS;
      automatic int channels[PER_ROUND];

      // Start one round of channels
      for (int j = 0; j < PER_ROUND; j++) begin
        automatic int ch = (j * NUM_CHANNELS) / PER_ROUND;
        automatic int k = first + j;
        channels[j] = ch;
        env.dump_log[ch].delete();
        env.channel[ch].cn0_dbhz = CN0_DBHZ;
        env.channel[ch].doppler_hz = 3000.0 - 500.0 * j;
        env.channel[ch].doppler_rate = 0.0;
        env.channel[ch].carrier_phase0 = env.rng.uniform();
        env.channel[ch].code_phase0 = 1700.0 * j + 211.5;
        env.start_channel(ch, start_at, code_errors[k], doppler_errors[k], phase_errors[k], 1'b1, handoff);
      end

      // Run to the end of the hold
      for (int ms = 50; ms <= BOUND_MS + HOLD_MS; ms += 50) begin
        env.run_until_sample(start_at + longint'(ms) * SAMPLES_PER_MS);
        env.note($sformatf("round %0d, %0d ms", first / PER_ROUND, ms));
      end

      // Check lock time and hold per start
      for (int j = 0; j < PER_ROUND; j++) begin
        automatic int ch = channels[j];
        automatic int k = first + j;
        automatic int lock_index = first_lock(ch);
        automatic longint lock_samples;
        automatic longint hold_end;
        automatic int dropped = -1;
        if (lock_index < 0) begin
          env.note($sformatf("start %0d: %.1f Hz, %.3f chip, %.3f cycle, no lock", k, doppler_errors[k],
                             code_errors[k], phase_errors[k]));
          env.check(1'b0, $sformatf("start %0d did not lock in %0d ms", k, BOUND_MS + HOLD_MS));
          worst = longint'(BOUND_MS + HOLD_MS) * SAMPLES_PER_MS;
          worst_start = k;
          continue;
        end
        lock_samples = env.dump_log[ch][lock_index].sample - start_at;
        hold_end = env.dump_log[ch][lock_index].sample + longint'(HOLD_MS) * SAMPLES_PER_MS;
        for (int i = lock_index; i < env.dump_log[ch].size() && env.dump_log[ch][i].sample <= hold_end; i++) begin
          if (dropped < 0 && env.dump_log[ch][i].record.track_state != 4'(TRACK_LOCKED)) dropped = i;
        end
        env.note($sformatf("start %0d: %.1f Hz, %.3f chip, %.3f cycle, locked after %.1f ms", k, doppler_errors[k],
                           code_errors[k], phase_errors[k], real'(lock_samples) / SAMPLES_PER_MS));
        env.check(lock_samples <= longint'(BOUND_MS) * SAMPLES_PER_MS, $sformatf(
                  "start %0d locked after %.1f ms, bound %0d ms", k, real'(lock_samples) / SAMPLES_PER_MS, BOUND_MS));
        env.check(env.dump_log[ch][$].sample >= hold_end, $sformatf("start %0d ran out before its hold ended", k));
        env.check(dropped < 0, $sformatf("start %0d left TRACK_LOCKED within %0d ms of its lock", k, HOLD_MS));
        if (lock_samples > worst) begin
          worst = lock_samples;
          worst_start = k;
        end
      end

    end

    env.note($sformatf("worst lock time %.1f ms (start %0d), bound %0d ms", real'(worst) / SAMPLES_PER_MS, worst_start,
                       BOUND_MS));
    env.drain(100_000);
    env.finish();
  end
end
