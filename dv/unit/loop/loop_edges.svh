// Extreme and degenerate taps

if (1) begin : loop_edges
  bit selected = kg_tb_test_pkg::picked("loop_edges");

  localparam int MAX_POSITIVE = 32'h7FFF_FFFF;
  localparam int MAX_NEGATIVE = 32'h8000_0000;

  // One dump with every tap set from three complex values
  function automatic dump_taps_t taps_of(int prompt_i, int prompt_q, int early_i, int early_q, int late_i, int late_q,
                                         int data_i);
    dump_taps_t taps;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      taps[tap].i = prompt_i;
      taps[tap].q = prompt_q;
    end
    taps[TAP_PILOT_E].i  = early_i;
    taps[TAP_PILOT_E].q  = early_q;
    taps[TAP_PILOT_L].i  = late_i;
    taps[TAP_PILOT_L].q  = late_q;
    taps[TAP_PILOT_SE].i = late_i;
    taps[TAP_PILOT_SE].q = late_q;
    taps[TAP_PILOT_SL].i = early_i;
    taps[TAP_PILOT_SL].q = early_q;
    taps[TAP_DATA_P].i   = data_i;
    taps[TAP_DATA_P].q   = -data_i;
    return taps;
  endfunction

  initial if (selected) begin
    automatic int ch = 1;
    automatic longint start_at = 300;
    automatic int random_dumps = 40;
    loop_cfg_t settings;

    env.setup("loop_edges");
    env.watchdog_cycles = 20_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 2.0, 0.125, 3, 30.0);
    env.open_loop[ch] = 1'b1;
    env.channel[ch].code_phase0 = 100.5;

    // Zeros, axes, full scale and saturated ratios
    env.tap_override[ch].push_back(taps_of(0, 0, 0, 0, 0, 0, 0));
    env.tap_override[ch].push_back(taps_of(0, 1_000_000, 5000, 0, 5000, 0, MAX_POSITIVE));
    env.tap_override[ch].push_back(taps_of(0, -1_000_000, 0, 5000, 5000, 0, MAX_POSITIVE));
    env.tap_override[ch].push_back(taps_of(-1_000_000, 0, 1000, 0, 0, 0, MAX_POSITIVE));
    env.tap_override[ch].push_back(taps_of(1_000_000, 1, 0, 0, 1000, 0, MAX_NEGATIVE));
    env.tap_override[ch].push_back(taps_of(MAX_POSITIVE, MAX_POSITIVE, MAX_POSITIVE, 0, MAX_NEGATIVE, 0, -7));
    env.tap_override[ch].push_back(taps_of(MAX_NEGATIVE, MAX_NEGATIVE, MAX_NEGATIVE, MAX_NEGATIVE, 1, 1, 7));
    env.tap_override[ch].push_back(taps_of(MAX_NEGATIVE, 0, 0, MAX_NEGATIVE, MAX_POSITIVE, MAX_POSITIVE, 0));
    env.tap_override[ch].push_back(taps_of(1024, 0, 4096, 0, 0, 4096, 1));
    env.tap_override[ch].push_back(taps_of(-1024, -1, 4095, 1, -4095, -1, -1));
    for (int k = 0; k < random_dumps; k++) begin
      automatic int scale = 1 << env.rng.range(4, 30);
      env.tap_override[ch].push_back(taps_of(
                                     env.rng.range(
                                         -scale, scale
                                     ),
                                     env.rng.range(
                                         -scale, scale
                                     ),
                                     env.rng.range(
                                         -scale, scale
                                     ),
                                     env.rng.range(
                                         -scale, scale
                                     ),
                                     env.rng.range(
                                         -scale, scale
                                     ),
                                     env.rng.range(
                                         -scale, scale
                                     ),
                                     env.rng.range(
                                         -scale, scale)
                                     ));
    end
    env.tap_override_count[ch] = env.tap_override[ch].size();
    env.start_channel(ch, start_at, 0.0, 0.0, 0.0, 1'b1, settings);

    // Run every crafted dump through and stop the channel
    while (env.tap_override_count[ch] != 0) env.wait_cycles(2000);
    env.stop_channel(ch, env.sample_now + 10);
    env.run_until_sample(env.sample_now + 2 * SAMPLES_PER_MS);
    env.drain(50_000);
    env.check(env.dump_log[ch].size() >= 50, $sformatf("%0d dumps checked", env.dump_log[ch].size()));
    env.finish();
  end
end
