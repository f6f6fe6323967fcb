// Double estimator started on a BOC side peak

if (1) begin : loop_sidepeak
  bit selected = kg_tb_test_pkg::picked("loop_sidepeak");

  initial if (selected) begin
    automatic int channels[$] = '{2, NUM_CHANNELS - 5};
    automatic real code_errors[2] = '{0.45, -0.45};
    automatic longint start_at = 400;
    loop_cfg_t settings;

    env.setup("loop_sidepeak");
    env.watchdog_cycles = 30_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    // Hand over half a chip off, where the BOC(1,1) prompt has its side peak
    foreach (channels[i]) begin
      env.channel[channels[i]].doppler_hz  = 900.0 - 1800.0 * i;
      env.channel[channels[i]].code_phase0 = 2500.5 + 40.0 * i;
      env.start_channel(channels[i], start_at, code_errors[i], 5.0, 0.0, 1'b1, settings);
    end
    env.run_until_sample(start_at + 1_500 * SAMPLES_PER_MS);
    env.drain(100_000);

    // The step must bring the code to the main peak and keep the data sign
    foreach (channels[i]) begin
      automatic int ch = channels[i];
      automatic int steps = 0;
      automatic int last = env.dump_log[ch].size() - 1;
      for (int k = 1; k <= last; k++) begin
        automatic
        longint
        jump = longint'(env.dump_log[ch][k].record.subc_ofs) - longint'(env.dump_log[ch][k-1].record.subc_ofs);
        if (jump > 64'sh4000_0000 || jump < -64'sh4000_0000) steps++;
      end
      env.note($sformatf(
               "channel %0d: %0d side-peak steps, final code error %.3f chip, state %0d",
               ch,
               steps,
               env.dump_log[ch][last].code_error,
               env.dump_log[ch][last].record.track_state
               ));
      env.check(steps >= 1, $sformatf("channel %0d made no side-peak step", ch));
      env.check(abs_real(env.dump_log[ch][last].code_error) < 0.1, $sformatf(
                "channel %0d ended %.3f chip from the main peak", ch, env.dump_log[ch][last].code_error));
      env.check(env.dump_log[ch][last].record.track_state == 4'(TRACK_LOCKED), $sformatf(
                "channel %0d is not locked at the end", ch));
    end
    env.finish();
  end
end
