// Every channel dumping on one sample, with inits queued

if (1) begin : loop_burst
  bit selected = kg_tb_test_pkg::picked("loop_burst");

  localparam int BURSTS = 6;
  localparam int INIT_BURST = 3;
  localparam int INIT_COUNT = (NUM_CHANNELS >= 16) ? NUM_CHANNELS / 4 : 4;
  localparam int LATENCY_LIMIT = 2000;

  initial if (selected) begin
    automatic longint start_at = 400;
    automatic longint burst_sample;
    automatic int burst_dumps;
    automatic int restarted;
    loop_cfg_t settings;

    env.setup("loop_burst");
    env.watchdog_cycles = 20_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);

    // Same code phase everywhere, so every ms boundary is one sample for all
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      env.channel[ch].doppler_hz = -3000.0 + 125.0 * ch;
      env.channel[ch].code_phase0 = 700.0125;
      env.channel[ch].carrier_phase0 = env.rng.uniform();
      env.start_channel(ch, start_at, 0.0, 0.0, 0.0, 1'b1, settings);
    end

    env.run_until_sample(start_at + 1);
    for (int burst = 0; burst < BURSTS; burst++) begin
      // Stop just before the boundary and queue the inits with the dumps
      burst_sample = env.channel[0].next_epoch;
      env.run_until_sample(burst_sample - 2);
      burst_dumps = env.dumps_total;
      if (burst == INIT_BURST) begin
        for (int i = 0; i < INIT_COUNT; i++) begin
          restarted = (i * 7 + 3) % NUM_CHANNELS;
          env.start_channel(restarted, burst_sample + 400, 0.0, 10.0, 0.0, 1'b1, settings);
        end
      end
      env.run_until_sample(burst_sample + 1);
      env.check(env.dumps_total - burst_dumps == NUM_CHANNELS, $sformatf(
                "burst %0d had %0d dumps on one sample", burst, env.dumps_total - burst_dumps));
      env.run_until_sample(burst_sample + longint'(env.cfg.apply_delay) + 4);
      env.note($sformatf(
               "burst %0d at sample %0d: worst latency so far %0d cycles, late %0d",
               burst,
               burst_sample,
               env.max_latency_cycles,
               env.late_updates
               ));
    end
    env.drain(50_000);

    env.note($sformatf(
             "worst dump-to-update latency %0d cycles (limit %0d), engine max_latency %0d cycles",
             env.max_latency_cycles,
             LATENCY_LIMIT,
             env.status.max_latency
             ));
    env.check(env.max_latency_cycles <= longint'(LATENCY_LIMIT), "dump-to-update latency above 2,000 cycles");
    env.check(env.max_latency_cycles < longint'(env.cfg.apply_delay) * longint'(CYCLES_PER_SAMPLE),
              "an update arrived after its apply sample");
    env.check(env.late_updates == 0, $sformatf("%0d late updates", env.late_updates));
    env.check(longint'(env.status.max_latency) <= env.max_latency_cycles,
              "engine max_latency exceeds the latency seen at the lane");
    env.check(env.discards_total == INIT_COUNT, $sformatf(
              "%0d discarded records, expected %0d (one per restart)", env.discards_total, INIT_COUNT));
    env.finish();
  end
end
