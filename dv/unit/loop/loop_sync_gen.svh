// Restart while a sync request is queued or searched, and a failed sync that retries

if (1) begin : loop_sync_gen
  bit selected = kg_tb_test_pkg::picked("loop_sync_gen");

  localparam int SYNCED_DUMPS = 10;

  function automatic int first_synced(int ch, gen_t gen);
    for (int i = 0; i < env.dump_log[ch].size(); i++)
    if (env.dump_log[ch][i].gen == gen && env.dump_log[ch][i].record.flags[FLAG_SEC_SYNC]) return i;
    return -1;
  endfunction

  function automatic bit synced_for(int ch, int dumps);
    automatic int first = first_synced(ch, env.channel_gen[ch]);
    return first >= 0 && env.dump_log[ch].size() >= first + dumps;
  endfunction

  // A request of the channel sits in the behavioural synchronizer
  function automatic bit searching(int ch);
    foreach (env.sync_jobs[i]) if (int'(env.sync_jobs[i].request.channel) == ch) return 1'b1;
    return 1'b0;
  endfunction

  // Restart a channel at once with a new generation
  task automatic restart(int ch, loop_cfg_t settings);
    automatic longint now = env.sample_now;
    env.stop_channel(ch, now + 40);
    env.start_channel(ch, now + 400, 0.01, 1.0, 0.1, 1'b1, settings);
  endtask

  initial if (selected) begin
    automatic int queued = 3;
    automatic int searched = NUM_CHANNELS - 2;
    automatic int retried = NUM_CHANNELS / 2 + 1;
    automatic longint start_at = 300;
    automatic longint limit;
    automatic int stale_before;
    automatic int failed_before;
    int checked[3];
    loop_cfg_t settings;

    env.setup("loop_sync_gen");
    env.watchdog_cycles = 80_000_000;
    env.known_secondary = 1'b0;
    env.cfg.sync_enable = 1'b1;
    env.cfg.sync_signs = 8'd32;
    env.cfg.sync_threshold = 8'd28;
    env.cfg.sync_margin = 8'd6;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    env.channel[queued].doppler_hz = -300.0;
    env.channel[queued].code_phase0 = 1200.5;
    env.start_channel(queued, start_at, 0.01, 1.0, 0.1, 1'b1, settings);
    env.channel[searched].doppler_hz = 400.0;
    env.channel[searched].code_phase0 = 2100.5;
    env.start_channel(searched, start_at, 0.01, 1.0, 0.1, 1'b1, settings);

    // Hold the request stream so the first request waits in the engine
    env.sync_ready_percent = 0;
    limit = start_at + 2_000 * SAMPLES_PER_MS;
    while (!env.sync_reqs.valid && env.sample_now < limit) env.wait_cycles(2_000);
    env.check(env.sync_reqs.valid, "no sync request was queued");
    env.note($sformatf("request of channel %0d queued, restarting it", env.sync_reqs.data.channel));
    if (int'(env.sync_reqs.data.channel) == searched) begin
      searched = queued;
      queued = NUM_CHANNELS - 2;
    end
    stale_before = env.sync_stale_total;
    restart(queued, settings);

    // Let the search start, hold its result and restart the other channel meanwhile
    env.sync_hold = 1'b1;
    env.sync_ready_percent = 100;
    while (!searching(searched) && env.sample_now < limit) env.wait_cycles(2_000);
    env.check(searching(searched), $sformatf("no request of channel %0d reached the search", searched));
    env.note($sformatf("request of channel %0d in the search, restarting it", searched));
    restart(searched, settings);
    env.run_until_sample(env.sample_now + 30 * SAMPLES_PER_MS);
    env.sync_hold = 1'b0;

    // Both new generations sync on their own requests
    limit = env.sample_now + 2_500 * SAMPLES_PER_MS;
    while (!(synced_for(queued, SYNCED_DUMPS) && synced_for(searched, SYNCED_DUMPS)) && env.sample_now < limit)
      env.wait_cycles(20_000);
    env.check(env.sync_stale_total >= stale_before + 2, $sformatf(
              "%0d stale results after the restarts, expected 2", env.sync_stale_total - stale_before));
    env.check(synced_for(queued, SYNCED_DUMPS), $sformatf("restarted channel %0d did not sync", queued));
    env.check(synced_for(searched, SYNCED_DUMPS), $sformatf("restarted channel %0d did not sync", searched));

    // A threshold no result can reach fails the first request, and the channel retries
    failed_before = env.sync_failed_total;
    env.cfg.sync_threshold = 8'd255;
    env.channel[retried].doppler_hz = 150.0;
    env.channel[retried].code_phase0 = 5000.75;
    env.start_channel(retried, env.sample_now + 200, 0.01, 1.0, 0.1, 1'b1, settings);
    limit = env.sample_now + 2_000 * SAMPLES_PER_MS;
    while (env.sync_failed_total == failed_before && env.sample_now < limit) env.wait_cycles(20_000);
    env.check(env.sync_failed_total > failed_before, "no sync result failed");
    env.cfg.sync_threshold = 8'd28;
    limit = env.sample_now + 1_500 * SAMPLES_PER_MS;
    while (!synced_for(retried, SYNCED_DUMPS) && env.sample_now < limit) env.wait_cycles(20_000);
    env.check(synced_for(retried, SYNCED_DUMPS), $sformatf("channel %0d did not sync after the retry", retried));
    env.drain(200_000);
    checked = '{queued, searched, retried};

    // Labels of the synced generations match the signal
    foreach (checked[i]) begin
      automatic int ch = checked[i];
      automatic int first = first_synced(ch, env.channel_gen[ch]);
      if (first < 0) continue;
      for (int k = first + 1; k < env.dump_log[ch].size(); k++) begin
        automatic real mid = real'(env.dump_log[ch][k].sample) - real'(env.dump_log[ch][k].interval) / 2.0;
        automatic int true_index = env.channel[ch].true_secondary_index(longint'(mid));
        env.check(env.dump_log[ch][k].sec_idx == SEC_IDX_W'(true_index), $sformatf(
                  "channel %0d dump %0d secondary index %0d, signal %0d", ch, k, env.dump_log[ch][k].sec_idx,
                  true_index));
      end
    end
    env.note($sformatf("sync results: %0d found, %0d failed, %0d stale", env.sync_found_total, env.sync_failed_total,
                       env.sync_stale_total));
    env.finish();
  end
end
