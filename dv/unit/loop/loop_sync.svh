// Secondary sync from a wrong index, one channel settled at pi

if (1) begin : loop_sync
  bit selected = kg_tb_test_pkg::picked("loop_sync");

  localparam int NUM_TRACKED = 3;
  localparam int SYNCED_DUMPS = 30;

  int tracked[NUM_TRACKED];
  real phase_errors[NUM_TRACKED] = '{0.48, 0.02, 0.3};

  // Index of the first record with the sync flag, or -1
  function automatic int first_synced(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++)
    if (env.dump_log[ch][i].record.flags[FLAG_SEC_SYNC]) return i;
    return -1;
  endfunction

  function automatic bit all_synced();
    foreach (tracked[i]) begin
      automatic int first = first_synced(tracked[i]);
      if (first < 0 || env.dump_log[tracked[i]].size() < first + SYNCED_DUMPS) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial if (selected) begin
    automatic longint start_at = 300;
    loop_cfg_t settings;

    env.setup("loop_sync");
    env.watchdog_cycles = 60_000_000;
    env.known_secondary = 1'b0;
    env.cfg.sync_enable = 1'b1;
    env.cfg.sync_signs = 8'd64;
    env.cfg.sync_threshold = 8'd56;
    env.cfg.sync_margin = 8'd8;
    tracked[0] = 2;
    tracked[1] = NUM_CHANNELS / 2;
    tracked[2] = NUM_CHANNELS - 3;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    // Start each replica on a random secondary index
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      env.channel[ch].doppler_hz = 600.0 - 500.0 * i;
      env.channel[ch].code_phase0 = 2000.25 + 700.0 * i;
      env.channel[ch].carrier_phase0 = 0.1 * i;
      env.start_channel(ch, start_at, 0.01, 1.0, phase_errors[i], 1'b1, settings);
    end

    while (!all_synced() && env.sample_now < start_at + 2_500 * SAMPLES_PER_MS) env.wait_cycles(20_000);
    env.drain(100_000);

    env.check(env.sync_found_total >= NUM_TRACKED, $sformatf("%0d sync results found", env.sync_found_total));
    foreach (tracked[i]) check_channel(tracked[i]);
    env.finish();
  end

  // After sync every label, the polarity and every soft symbol agree with the signal
  task automatic check_channel(int ch);
    automatic int first = first_synced(ch);
    automatic int symbols = 0;
    automatic int agree = 0;
    automatic bit settled_pi;
    env.check(first >= 0, $sformatf("channel %0d never synchronized", ch));
    if (first < 0) return;
    settled_pi = abs_real(wrap_half(env.dump_log[ch][first].carrier_error)) > 0.25;
    env.note($sformatf("channel %0d synchronized at dump %0d, carrier at %s, offset %0d", ch, first,
                       settled_pi ? "pi" : "zero", env.dump_log[ch][first].update.sec_adjust));
    env.check(env.dump_log[ch][first].update.sec_adjust != '0 || env.dump_log[ch][first].update.status.polarity ==
              settled_pi, $sformatf("channel %0d synchronized without a correction", ch));
    for (int k = first + 1; k < env.dump_log[ch].size(); k++) begin
      automatic real mid = real'(env.dump_log[ch][k].sample) - real'(env.dump_log[ch][k].interval) / 2.0;
      automatic int true_index = env.channel[ch].true_secondary_index(longint'(mid));
      automatic real error = env.dump_log[ch][k].carrier_error;
      env.check(env.dump_log[ch][k].sec_idx == SEC_IDX_W'(true_index), $sformatf(
                "channel %0d dump %0d secondary index %0d, signal %0d", ch, k, env.dump_log[ch][k].sec_idx, true_index));
      env.check((env.dump_log[ch][k].sec_chip ? -1 : 1) == env.dump_log[ch][k].secondary_chip, $sformatf(
                "channel %0d dump %0d secondary chip %0b against the signal's %0d", ch, k, env.dump_log[ch][k].sec_chip,
                env.dump_log[ch][k].secondary_chip));
      env.check(env.dump_log[ch][k].record.flags[FLAG_POLARITY] == settled_pi && env.dump_log[ch][k].record.flags[FLAG_SEC_SYNC], $sformatf(
                "channel %0d dump %0d polarity %0b sync %0b with the carrier at %s", ch, k,
                env.dump_log[ch][k].record.flags[FLAG_POLARITY], env.dump_log[ch][k].record.flags[FLAG_SEC_SYNC], settled_pi ? "pi" : "zero"));
      env.check(abs_real(wrap_half(error - (settled_pi ? 0.5 : 0.0))) < 0.1, $sformatf(
                "channel %0d dump %0d carrier error %.3f cycle left its half cycle", ch, k, error));
      if (env.dump_log[ch][k].record.flags[FLAG_SYMBOL]) begin
        symbols++;
        if ((int'(env.dump_log[ch][k].record.soft_symbol) > 0) == (env.dump_log[ch][k].data_symbol > 0)) agree++;
      end
    end
    env.note($sformatf("channel %0d: %0d symbols after sync, %0d with the data sign", ch, symbols, agree));
    env.check(symbols >= SYNCED_DUMPS - 2, $sformatf("channel %0d gave %0d symbols after sync", ch, symbols));
    env.check(agree == symbols, $sformatf("channel %0d: %0d of %0d symbols have the data sign", ch, agree, symbols));
  endtask
end
