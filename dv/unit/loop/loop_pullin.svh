// Pull-in and switch to 10 ms dumps

if (1) begin : loop_pullin
  bit selected = kg_tb_test_pkg::picked("loop_pullin");

  localparam int NUM_TRACKED = 3;
  localparam int TEN_MS_DUMPS = 40;
  localparam int SETTLED_DUMPS = 10;

  int tracked[NUM_TRACKED];
  real code_errors[NUM_TRACKED] = '{0.12, -0.1, 0.05};
  real doppler_errors[NUM_TRACKED] = '{200.0, -150.0, 80.0};

  // Index of the first locked record, or -1
  function automatic int first_locked(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++)
    if (env.dump_log[ch][i].record.track_state == 4'(TRACK_LOCKED)) return i;
    return -1;
  endfunction

  function automatic int ten_ms_dumps(int ch);
    automatic int lock_index = first_locked(ch);
    return (lock_index < 0) ? 0 : env.dump_log[ch].size() - lock_index - 1;
  endfunction

  initial if (selected) begin
    loop_cfg_t settings;
    longint start_at;
    longint deadline;
    bit done;

    env.setup("loop_pullin");
    env.watchdog_cycles = 40_000_000;
    tracked[0] = 0;
    tracked[1] = NUM_CHANNELS / 2 + 1;
    tracked[2] = NUM_CHANNELS - 1;
    env.reset_dut(10);

    // Acquisition hands over with residual Doppler and code error
    settings = env.make_loop_cfg(10.0, 10.0, 1.0, 0.125, 20, 30.0);
    start_at = 200;
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      env.channel[ch].cn0_dbhz = 45.0;
      env.channel[ch].doppler_hz = 1200.0 - 900.0 * i;
      env.channel[ch].doppler_rate = 0.5;
      env.channel[ch].carrier_phase0 = env.rng.uniform();
      env.channel[ch].code_phase0 = 1000.0 * i + 3.7;
      env.start_channel(ch, start_at, code_errors[i], doppler_errors[i], 0.0, 1'b1, settings);
    end

    // Run until every channel has locked and made its 10 ms dumps
    deadline = start_at + 1_500 * SAMPLES_PER_MS;
    done = 1'b0;
    while (!done && env.sample_now < deadline) begin
      env.wait_cycles(20_000);
      done = 1'b1;
      foreach (tracked[i]) if (ten_ms_dumps(tracked[i]) < TEN_MS_DUMPS) done = 1'b0;
      foreach (tracked[i]) begin
        automatic int ch = tracked[i];
        if (env.dump_log[ch].size() % 100 == 0 && env.dump_log[ch].size() != 0)
          env.note($sformatf(
                   "channel %0d: %0d dumps, state %0d, code error %.3f chip",
                   ch,
                   env.dump_log[ch].size(),
                   env.dump_log[ch][$].record.track_state,
                   env.dump_log[ch][$].code_error
                   ));
      end
    end
    env.drain(100_000);

    // Lock, switch and accuracy per channel
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      automatic int lock_index = first_locked(ch);
      env.check(lock_index >= 0, $sformatf("channel %0d never reached TRACK_LOCKED", ch));
      if (lock_index < 0) continue;
      env.note($sformatf(
               "channel %0d locked at dump %0d, sample %0d", ch, lock_index, env.dump_log[ch][lock_index].sample));
      env.check(env.dump_log[ch][lock_index].epoch && !env.dump_log[ch][lock_index].update.sub_dump, $sformatf(
                "channel %0d switched on a dump that is not a code epoch", ch));
      env.check(ten_ms_dumps(ch) >= TEN_MS_DUMPS, $sformatf("channel %0d made %0d 10 ms dumps", ch, ten_ms_dumps(ch)));
      for (int k = lock_index + 1; k < env.dump_log[ch].size(); k++) begin
        check_ten_ms(ch, k, k >= env.dump_log[ch].size() - SETTLED_DUMPS);
      end
    end
    env.finish();
  end

  // Dumps after the switch are whole code periods, locked, and settled ones are on the peak
  task automatic check_ten_ms(int ch, int k, bit settled);
    real period_samples = real'(PRIMARY_LEN) * SAMPLE_RATE / CHIP_RATE_HZ;
    real phase_error = wrap_half(2.0 * env.dump_log[ch][k].carrier_error) / 2.0;
    env.check(env.dump_log[ch][k].epoch && env.dump_log[ch][k].ms_idx == 4'd9, $sformatf(
              "channel %0d dump %0d after the switch is not a code epoch", ch, k));
    env.check(abs_real(real'(env.dump_log[ch][k].interval) - period_samples) < 2.0, $sformatf(
              "channel %0d dump %0d spans %0d samples", ch, k, env.dump_log[ch][k].interval));
    env.check(env.dump_log[ch][k].record.track_state == 4'(TRACK_LOCKED), $sformatf(
              "channel %0d dump %0d state %0d after lock", ch, k, env.dump_log[ch][k].record.track_state));
    if (!settled) return;
    env.check(abs_real(phase_error) < 0.05, $sformatf(
              "channel %0d dump %0d carrier error %.3f cycle", ch, k, phase_error));
    env.check(abs_real(env.dump_log[ch][k].code_error) < 0.05, $sformatf(
              "channel %0d dump %0d code error %.3f chip", ch, k, env.dump_log[ch][k].code_error));
  endtask
end
