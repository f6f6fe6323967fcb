// Stop and restart with a dump in flight

if (1) begin : loop_restart
  bit selected = kg_tb_test_pkg::picked("loop_restart");

  // Dump of the channel at a sample, or -1
  function automatic int find_dump(int ch, longint sample);
    for (int i = 0; i < env.dump_log[ch].size(); i++) if (env.dump_log[ch][i].sample == sample) return i;
    return -1;
  endfunction

  initial if (selected) begin
    automatic int target = 2;
    automatic int other = NUM_CHANNELS - 3;
    automatic longint start_at = 500;
    automatic longint dump_sample;
    automatic int index;
    automatic gen_t old_gen;
    loop_cfg_t settings;
    loop_cfg_t changed;

    env.setup("loop_restart");
    env.watchdog_cycles = 20_000_000;
    env.update_ready_percent = 70;
    env.record_ready_percent = 60;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    env.channel[target].code_phase0 = 1500.0;
    env.channel[target].doppler_hz = 1234.0;
    env.channel[other].code_phase0 = 1500.0;
    env.channel[other].doppler_hz = -987.0;
    env.start_channel(target, start_at, 0.02, 20.0, 0.0, 1'b1, settings);
    env.start_channel(other, start_at, -0.02, -20.0, 0.0, 1'b1, settings);
    env.run_until_sample(start_at + 20 * SAMPLES_PER_MS);

    // Case A: stop and init offered with the dump, so the commands win the beat
    dump_sample = env.channel[target].next_epoch;
    env.run_until_sample(dump_sample - 2);
    old_gen = env.channel_gen[target];
    env.stop_channel(target, dump_sample + 50);
    env.start_channel(target, dump_sample + 300, 0.01, 10.0, 0.0, 1'b1, settings);
    env.run_until_sample(dump_sample + 2 * SAMPLES_PER_MS);
    index = find_dump(target, dump_sample);
    env.check(index >= 0, "dump of the old generation missing");
    if (index >= 0) begin
      env.check(env.dump_log[target][index].gen == old_gen && env.dump_log[target][index].record.flags[FLAG_DISCARDED],
                "old generation dump behind stop and init not marked discarded");
      env.check(!env.dump_log[target][index].got_update, "old generation dump behind stop and init got an update");
    end

    // Case B: the dump is accepted first and the commands follow inside its four beats
    env.run_until_sample(env.sample_now + 20 * SAMPLES_PER_MS);
    dump_sample = env.channel[target].next_epoch;
    env.run_until_sample(dump_sample);
    env.wait_cycles(24);
    old_gen = env.channel_gen[target];
    env.stop_channel(target, dump_sample + 50);
    env.start_channel(target, dump_sample + 300, -0.01, -10.0, 0.0, 1'b1, settings);
    env.run_until_sample(dump_sample + 2 * SAMPLES_PER_MS);
    index = find_dump(target, dump_sample);
    env.check(index >= 0, "dump before the stop missing");
    if (index >= 0)
      env.note($sformatf(
               "dump accepted before the stop: discarded %0b, update %0b",
               env.dump_log[target][index].record.flags[FLAG_DISCARDED],
               env.dump_log[target][index].got_update
               ));

    // Settings: new lock count for the restarted channel, a stale one for the other
    changed = settings;
    changed.lock_count = 8'd5;
    changed.cn0_lock_min = 16'(33 * 256);
    env.send_settings(target, changed);
    env.channel_gen[other] = env.channel_gen[other] + 8'd1;
    env.send_settings(other, changed);
    env.channel_gen[other] = env.channel_gen[other] - 8'd1;

    // A stopped channel makes no further updates
    env.run_until_sample(env.sample_now + 30 * SAMPLES_PER_MS);
    env.stop_channel(other, env.sample_now + 40);
    env.run_until_sample(env.sample_now + 10 * SAMPLES_PER_MS);
    env.drain(100_000);
    env.check(env.discards_total >= 1, $sformatf("%0d discarded records", env.discards_total));
    env.check(env.dump_log[target][env.dump_log[target].size()-1].gen == env.channel_gen[target],
              "restarted channel does not run in its new generation");
    env.finish();
  end
end
