// Coherent sums of 20 and 100 ms across the secondary code wrap

if (1) begin : loop_coherent
  bit selected = kg_tb_test_pkg::picked("loop_coherent");

  localparam int NUM_TRACKED = 4;
  localparam int WRAP_PERIOD = 200;

  int tracked[NUM_TRACKED];
  int epochs[NUM_TRACKED] = '{2, 2, 10, 10};
  real bandwidths[NUM_TRACKED] = '{4.0, 4.0, 1.0, 1.0};
  bit narrowed[NUM_TRACKED];
  int stepped_at[NUM_TRACKED];
  int final_at[NUM_TRACKED];

  function automatic int first_synced(int ch);
    for (int i = 0; i < env.dump_log[ch].size(); i++)
    if (env.dump_log[ch][i].record.flags[FLAG_SEC_SYNC]) return i;
    return -1;
  endfunction

  // Start the intervals so that index 1799 falls inside one, never at its end
  function automatic bit aligned(int ch, int count);
    automatic int last;
    if (env.pending[ch].size() != 0 || env.dump_log[ch].size() == 0) return 1'b0;
    last = int'(env.dump_log[ch][$].sec_idx);
    return (count == 2) ? (last % 2 == 0) : (last % 10 != 9);
  endfunction

  // A closed coherent interval that holds the dumps of index 1799 and 0
  function automatic bit spans_wrap(int ch, int from);
    for (int i = from; i + 1 < env.dump_log[ch].size(); i++) begin
      if (env.dump_log[ch][i].sec_idx == SEC_IDX_W'(SECONDARY_LEN - 1) && env.dump_log[ch][i+1].sec_idx == '0 &&
          env.dump_log[ch][i].record.coherent_disc == '0) begin
        for (int k = i + 1; k < env.dump_log[ch].size(); k++) begin
          if (env.dump_log[ch][k].record.coherent_disc != '0) begin
            env.note($sformatf("channel %0d: coherent interval closed at dump %0d holds index 1799 (dump %0d) and 0",
                               ch, k, i));
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  initial if (selected) begin
    automatic longint start_at = 300;
    automatic longint wrap_sample = start_at + longint'(WRAP_PERIOD) * 10 * SAMPLES_PER_MS;
    automatic bit spanned[2] = '{1'b0, 1'b0};
    automatic bit done;
    automatic int early_channel = NUM_CHANNELS - 1;
    automatic int closing = 0;
    automatic int first;
    loop_cfg_t settings;
    loop_cfg_t coherent;
    loop_cfg_t early;

    env.setup("loop_coherent");
    env.watchdog_cycles = 80_000_000;
    env.cfg.sync_enable = 1'b1;
    env.cfg.sync_signs = 8'd32;
    env.cfg.sync_threshold = 8'd28;
    env.cfg.sync_margin = 8'd6;
    for (int i = 0; i < NUM_TRACKED; i++) tracked[i] = 1 + i * (NUM_CHANNELS - 2) / NUM_TRACKED;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    // One more channel asks for 20 ms from its INIT, so the sync result itself starts the coherent sums
    early = env.make_loop_cfg(4.0, 10.0, 0.5, 0.125, 20, 30.0);
    early.coherent_epochs = 4'd2;
    env.channel[early_channel].doppler_hz = -250.0;
    env.channel[early_channel].doppler_rate = 0.0;
    env.channel[early_channel].code_phase0 = 7000.5;
    env.start_channel(early_channel, start_at, 0.01, 1.0, 0.05, 1'b1, early);

    // The true secondary index reaches 1799 about 1.5 s in
    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      env.channel[ch].doppler_hz = 900.0 - 450.0 * i;
      env.channel[ch].doppler_rate = 0.0;
      env.channel[ch].code_phase0 = 300.5 + 2000.0 * i;
      env.channel[ch].secondary_start = SECONDARY_LEN - WRAP_PERIOD - i;
      env.channel[ch].carrier_phase0 = 0.2 * i;
      env.start_channel(ch, start_at, 0.01, 1.0, 0.05, 1'b1, settings);
      narrowed[i] = 1'b0;
      stepped_at[i] = -1;
      final_at[i] = -1;
    end

    // Once synchronized, go to 20 ms at 4 Hz, and the 100 ms channels on to 1 Hz after 30 dumps
    done = 1'b0;
    while (!done && env.sample_now < wrap_sample + 60 * 10 * SAMPLES_PER_MS) begin
      env.wait_cycles(2_000);
      foreach (tracked[i]) begin
        automatic int ch = tracked[i];
        if (epochs[i] == 10 && stepped_at[i] < 0 && first_synced(ch) >= 0) begin
          coherent = env.make_loop_cfg(4.0, 10.0, 0.5, 0.125, 20, 30.0);
          coherent.coherent_epochs = 4'd2;
          env.send_settings(ch, coherent);
          stepped_at[i] = env.dump_log[ch].size();
          env.note($sformatf("channel %0d synchronized, coherent over 20 ms with Bn 4.0 Hz", ch));
        end
        if (!narrowed[i] && first_synced(ch) >= 0 && aligned(ch, epochs[i]) &&
            (epochs[i] == 2 || (stepped_at[i] >= 0 && env.dump_log[ch].size() >= stepped_at[i] + 30))) begin
          coherent = env.make_loop_cfg(bandwidths[i], 10.0, 0.5, 0.125, 20, 30.0);
          coherent.coherent_epochs = 4'(epochs[i]);
          env.send_settings(ch, coherent);
          narrowed[i] = 1'b1;
          final_at[i] = env.dump_log[ch].size();
          env.note($sformatf("channel %0d coherent over %0d ms with Bn %.1f Hz", ch, 10 * epochs[i], bandwidths[i]));
        end
      end
      done = env.sample_now > wrap_sample + 40 * 10 * SAMPLES_PER_MS;
    end
    env.drain(200_000);

    foreach (tracked[i]) begin
      automatic int ch = tracked[i];
      automatic int first = first_synced(ch);
      env.check(narrowed[i], $sformatf("channel %0d never synchronized", ch));
      if (first < 0 || final_at[i] < 0) continue;
      if (spans_wrap(ch, first)) spanned[(epochs[i] == 2) ? 0 : 1] = 1'b1;
      for (int k = final_at[i] + 20; k < env.dump_log[ch].size(); k++) begin
        automatic real error = env.dump_log[ch][k].carrier_error;
        env.check(abs_real(wrap_half(2.0 * error)) < 0.2, $sformatf(
                  "channel %0d dump %0d carrier error %.3f cycle with %0d ms coherent", ch, k, error, 10 * epochs[i]));
        env.check(env.dump_log[ch][k].record.track_state == 4'(TRACK_LOCKED), $sformatf(
                  "channel %0d dump %0d not locked", ch, k));
      end
    end
    first = first_synced(early_channel);
    env.check(first >= 0, $sformatf("channel %0d with 20 ms from its INIT never synchronized", early_channel));
    if (first >= 0) begin
      for (int k = first + 1; k < env.dump_log[early_channel].size(); k++)
      if (env.dump_log[early_channel][k].record.coherent_disc != '0) closing++;
      env.check(closing * 2 + 2 >= env.dump_log[early_channel].size() - first - 1 && closing > 10, $sformatf(
                "channel %0d closed %0d coherent intervals in %0d dumps after sync", early_channel, closing,
                env.dump_log[early_channel].size() - first - 1));
    end
    env.check(spanned[0], "no 20 ms coherent interval spanned the secondary wrap");
    env.check(spanned[1], "no 100 ms coherent interval spanned the secondary wrap");
    env.check(env.coherent_checks > 20, $sformatf("only %0d coherent errors checked", env.coherent_checks));
    env.note($sformatf("%0d coherent errors checked against the testbench sum, worst %0d LSB", env.coherent_checks,
                       env.coherent_worst));
    env.finish();
  end
end
