// Costas ambiguity: one channel settles at pi, one at zero

if (1) begin : loop_costas
  bit selected = kg_tb_test_pkg::picked("loop_costas");

  localparam int TEN_MS_DUMPS = 30;

  initial if (selected) begin
    automatic int at_pi = 5;
    automatic int at_zero = NUM_CHANNELS - 4;
    automatic int channels[$] = '{at_pi, at_zero};
    automatic longint start_at = 250;
    automatic int lock_index;
    automatic int symbols;
    automatic int agree;
    loop_cfg_t settings;

    env.setup("loop_costas");
    env.watchdog_cycles = 30_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    // Replica carrier half a cycle off on one channel
    foreach (channels[i]) begin
      env.channel[channels[i]].doppler_hz = 400.0 - 800.0 * i;
      env.channel[channels[i]].code_phase0 = 4000.5 + 3.0 * i;
      env.channel[channels[i]].carrier_phase0 = 0.3;
    end
    env.start_channel(at_pi, start_at, 0.01, 0.5, 0.48, 1'b1, settings);
    env.start_channel(at_zero, start_at, 0.01, 0.5, 0.02, 1'b1, settings);
    env.wait_locked(channels, start_at + 900 * SAMPLES_PER_MS);
    env.run_until_sample(env.sample_now + TEN_MS_DUMPS * 10 * SAMPLES_PER_MS);
    env.drain(100_000);

    foreach (channels[i]) begin
      automatic int ch = channels[i];
      automatic bit expect_pi = (ch == at_pi);
      lock_index = env.first_in_state(ch, TRACK_LOCKED, 0);
      env.check(lock_index >= 0, $sformatf("channel %0d did not lock", ch));
      if (lock_index < 0) continue;
      symbols = 0;
      agree   = 0;
      for (int k = lock_index + 10; k < env.dump_log[ch].size(); k++) begin
        automatic real error = env.dump_log[ch][k].carrier_error;
        automatic bit  settled_pi = abs_real(wrap_half(error)) > 0.25;
        automatic int  soft_value = int'(env.dump_log[ch][k].record.soft_symbol);

        // Carrier settles where the test put it
        env.check(settled_pi == expect_pi, $sformatf("channel %0d dump %0d carrier error %.3f cycle", ch, k, error));

        // Polarity marks the half cycle, and the soft_value symbol then carries the data sign
        env.check(env.dump_log[ch][k].record.flags[FLAG_POLARITY] == settled_pi, $sformatf(
                  "channel %0d dump %0d polarity %0b with the carrier at %s",
                  ch,
                  k,
                  env.dump_log[ch][k].record.flags[FLAG_POLARITY],
                  settled_pi ? "pi" : "zero"
                  ));
        if (env.dump_log[ch][k].record.flags[FLAG_SYMBOL]) begin
          symbols++;
          if ((soft_value > 0) == (env.dump_log[ch][k].data_symbol > 0)) agree++;
        end
      end
      env.note($sformatf("channel %0d: %0d soft_value symbols, %0d agree with the data", ch, symbols, agree));
      env.check(symbols >= TEN_MS_DUMPS - 12, $sformatf("channel %0d gave %0d soft_value symbols", ch, symbols));
      env.check(agree == symbols, $sformatf(
                "channel %0d: %0d of %0d soft_value symbols have the data sign", ch, agree, symbols));
    end
    env.finish();
  end
end
