// Loss of lock when the signal goes away

if (1) begin : loop_loss
  bit selected = kg_tb_test_pkg::picked("loop_loss");

  initial if (selected) begin
    automatic int channels[$];
    automatic int removed = 1;
    automatic int kept = NUM_CHANNELS - 2;
    automatic int empty = NUM_CHANNELS - 1;
    automatic longint start_at = 300;
    automatic longint removed_at;
    automatic int lock_index;
    automatic int lost_index;
    loop_cfg_t settings;

    env.setup("loop_loss");
    env.watchdog_cycles = 40_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 35.0);

    // Two live signals and one channel that never had one
    channels = '{removed, kept};
    foreach (channels[i]) begin
      env.channel[channels[i]].doppler_hz = 700.0 - 1500.0 * i;
      env.channel[channels[i]].code_phase0 = 2000.0 + 10.0 * i;
      env.channel[channels[i]].carrier_phase0 = env.rng.uniform();
      env.start_channel(channels[i], start_at, 0.02, 30.0, 0.0, 1'b1, settings);
    end
    env.channel[empty].present = 1'b0;
    env.channel[empty].code_phase0 = 3000.0;
    env.start_channel(empty, start_at, 0.0, 0.0, 0.0, 1'b1, settings);
    env.wait_locked(channels, start_at + 900 * SAMPLES_PER_MS);
    foreach (channels[i])
    env.check(env.first_in_state(channels[i], TRACK_LOCKED, 0) >= 0, $sformatf("channel %0d did not lock", channels[i]
              ));

    // Remove one signal after a few 10 ms dumps
    env.run_until_sample(env.sample_now + 100 * SAMPLES_PER_MS);
    removed_at = env.sample_now;
    env.channel[removed].present = 1'b0;
    env.note($sformatf("signal of channel %0d removed at sample %0d", removed, removed_at));

    // Pull-in limit of the empty channel and loss of the removed one
    env.run_until_sample(start_at + 1_150 * SAMPLES_PER_MS);
    env.run_until_sample(removed_at + 1_000 * SAMPLES_PER_MS);
    env.drain(100_000);

    lock_index = env.first_in_state(removed, TRACK_LOCKED, 0);
    lost_index = env.first_in_state(removed, TRACK_LOST, 0);
    env.check(lost_index > lock_index && lock_index >= 0, $sformatf("channel %0d never lost lock", removed));
    if (lost_index > 0) begin
      env.note($sformatf(
               "channel %0d lost lock at sample %0d, %0d ms after removal",
               removed,
               env.dump_log[removed][lost_index].sample,
               (env.dump_log[removed][lost_index].sample - removed_at) / longint'(SAMPLES_PER_MS)
               ));
      env.check(env.dump_log[removed][lost_index].sample > removed_at, "lock lost before the signal went away");
      env.check(env.dump_log[removed][lost_index].sample < removed_at + 800 * SAMPLES_PER_MS,
                "lock held 800 ms after the signal went away");
      for (int k = lost_index; k < env.dump_log[removed].size(); k++)
      env.check(env.dump_log[removed][k].record.track_state == 4'(TRACK_LOST), $sformatf(
                "channel %0d left TRACK_LOST at dump %0d", removed, k));
    end
    env.check(env.first_in_state(kept, TRACK_LOST, 0) < 0, $sformatf("channel %0d lost lock with its signal", kept));
    env.check(env.seen_losses[kept] == 0, "loss event for the channel that kept its signal");

    // The channel without a signal gives up after 1,000 pull-in dumps
    lost_index = env.first_in_state(empty, TRACK_LOST, 0);
    env.check(lost_index == 999, $sformatf("channel %0d lost at dump %0d, expected dump 999", empty, lost_index));
    env.check(env.seen_losses[empty] == 1 && env.seen_losses[removed] == 1, $sformatf(
              "loss events %0d and %0d, expected one each", env.seen_losses[empty], env.seen_losses[removed]));
    foreach (env.loss_log[i]) begin
      automatic int ch = int'(env.loss_log[i].channel);
      env.check(env.loss_log[i].gen == env.channel_gen[ch], $sformatf(
                "loss event gen %0d for channel %0d", env.loss_log[i].gen, ch));
    end
    env.check(int'(env.status.loss_count) == 2, $sformatf("loss_count %0d", env.status.loss_count));
    env.finish();
  end
end
