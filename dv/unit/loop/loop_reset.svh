// Engine reset in mid-traffic

if (1) begin : loop_reset
  bit selected = kg_tb_test_pkg::picked("loop_reset");

  initial if (selected) begin
    automatic int channels[$] = '{0, 3, NUM_CHANNELS / 2, NUM_CHANNELS - 1};
    automatic longint start_at = 300;
    automatic longint dump_sample;
    automatic int stale_before;
    loop_cfg_t settings;

    env.setup("loop_reset");
    env.watchdog_cycles = 20_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);
    foreach (channels[i]) begin
      env.channel[channels[i]].doppler_hz  = 300.0 * i - 500.0;
      env.channel[channels[i]].code_phase0 = 6000.5;
      env.start_channel(channels[i], start_at, 0.02, 15.0, 0.0, 1'b1, settings);
    end
    env.run_until_sample(start_at + 30 * SAMPLES_PER_MS);

    // Reset while a dump of every channel is in flight
    dump_sample = env.channel[channels[0]].next_epoch;
    env.run_until_sample(dump_sample);
    env.wait_cycles(20);
    env.engine_reset_begin(6);

    // Offer an init from the last reset cycle on, then let the old generation run stale
    stale_before = env.discards_total;
    env.start_channel(channels[0], env.sample_now + 2 * SAMPLES_PER_MS, 0.02, 15.0, 0.0, 1'b1, settings);
    env.engine_reset_end();
    env.run_until_sample(env.sample_now + 5 * SAMPLES_PER_MS);
    env.check(env.discards_total > stale_before, "no discarded record for channels the reset made inactive");

    // Restart the rest and track again
    foreach (channels[i])
    if (i != 0) env.start_channel(channels[i], env.sample_now + 100, 0.02, 15.0, 0.0, 1'b1, settings);
    env.run_until_sample(env.sample_now + 60 * SAMPLES_PER_MS);
    env.drain(100_000);
    foreach (channels[i]) begin
      automatic int ch = channels[i];
      automatic int last = env.dump_log[ch].size() - 1;
      env.check(
          last >= 0 && env.dump_log[ch][last].gen == env.channel_gen[ch] &&
                    !env.dump_log[ch][last].record.flags[FLAG_DISCARDED],
          $sformatf("channel %0d does not track after the reset", ch));
    end
    env.finish();
  end
end
