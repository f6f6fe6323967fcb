// Streamed dump records under host rates

if (1) begin : loop_stream
  bit selected = kg_tb_test_pkg::picked("loop_stream");

  localparam int STREAM_DUMPS = 60;

  // Rates of the true signal at a sample, as a host loop would set them
  function automatic int host_carr_rate(int ch, longint n);
    return int'(env.channel[ch].true_doppler(n) / SAMPLE_RATE * TWO_POW_32);
  endfunction

  function automatic int unsigned host_code_rate(int ch, longint n);
    real doppler = env.channel[ch].true_doppler(n);
    return int'($floor((CHIP_RATE_HZ + doppler * CHIP_RATE_HZ / CARRIER_HZ) / SAMPLE_RATE * TWO_POW_32));
  endfunction

  initial if (selected) begin
    automatic int streamed = 4;
    automatic int closed = NUM_CHANNELS - 5;
    automatic int channels[$] = '{streamed, closed};
    automatic longint start_at = 300;
    automatic int first_stream;
    automatic int seen;
    automatic int writes = 0;
    automatic int records = 0;
    automatic int host_applied = 0;
    automatic longint last_sample;
    automatic longint interval;
    automatic longint apply_at;
    loop_cfg_t settings;
    loop_cfg_t stream;

    env.setup("loop_stream");
    env.watchdog_cycles = 60_000_000;
    env.reset_dut(10);
    settings = env.make_loop_cfg(10.0, 10.0, 0.5, 0.125, 20, 30.0);
    foreach (channels[i]) begin
      env.channel[channels[i]].doppler_hz = 700.0 - 1400.0 * i;
      env.channel[channels[i]].doppler_rate = 2.0;
      env.channel[channels[i]].code_phase0 = 3000.5 + 11.0 * i;
      env.start_channel(channels[i], start_at, 0.01, 2.0, 0.05, 1'b1, settings);
    end
    env.wait_locked(channels, start_at + 900 * SAMPLES_PER_MS);

    // Hand one channel to the host
    stream = settings;
    stream.stream_mode = 1'b1;
    env.send_settings(streamed, stream);
    first_stream = env.dump_log[streamed].size();

    // Host loop: new rates after each record, some on time, one late and one far ahead
    seen = env.dump_log[streamed].size();
    while (env.stream_records < STREAM_DUMPS && env.sample_now < start_at + 3_000 * SAMPLES_PER_MS) begin
      env.wait_cycles(500);
      if (env.dump_log[streamed].size() == seen) continue;
      seen = env.dump_log[streamed].size();
      last_sample = env.dump_log[streamed][$].sample;
      interval = env.dump_log[streamed][$].interval;
      case (writes % 10)
        3: apply_at = last_sample + 10;
        7: apply_at = last_sample + 3 * interval;
        default: apply_at = last_sample + interval + longint'(DEFAULT_APPLY_DELAY) + 1000;
      endcase
      env.send_rates(streamed, host_carr_rate(streamed, apply_at), host_code_rate(streamed, apply_at), apply_at);
      writes++;
    end
    env.drain(200_000);

    // Every dump of the streaming channel gave a dump record and an update
    while (first_stream < env.dump_log[streamed].size() &&
           env.dump_log[streamed][first_stream].record.entry_type != ENTRY_TYPE_DUMP)
      first_stream++;
    env.note($sformatf("channel %0d streams from dump %0d", streamed, first_stream));
    for (int k = first_stream; k < env.dump_log[streamed].size(); k++) begin
      if (env.dump_log[streamed][k].record.entry_type == ENTRY_TYPE_DUMP) records++;
      if (env.dump_log[streamed][k].update_apply != env.dump_log[streamed][k].sample + longint'(env.cfg.apply_delay))
        host_applied++;
      env.check(env.dump_log[streamed][k].got_update, $sformatf("channel %0d dump %0d got no update", streamed, k));
      env.check(abs_real(env.dump_log[streamed][k].code_error) < 0.1, $sformatf(
                "channel %0d dump %0d code error %.3f chip under host rates", streamed, k,
                env.dump_log[streamed][k].code_error));
    end
    env.check(records == env.dump_log[streamed].size() - first_stream, $sformatf(
              "%0d dump records for %0d dumps", records, env.dump_log[streamed].size() - first_stream));
    env.check(env.stream_records >= STREAM_DUMPS, $sformatf("%0d streamed records", env.stream_records));
    foreach (env.dump_log[closed][k])
    env.check(env.dump_log[closed][k].record.entry_type == ENTRY_TYPE_TRACK, $sformatf(
              "closed-loop channel %0d dump %0d gave a dump record", closed, k));
    env.check(host_applied > 0, "no update applied at a sample the host gave");
    env.note($sformatf("%0d host rate writes, %0d streamed records, %0d updates at the host's sample", writes,
                       env.stream_records, host_applied));
    env.finish();
  end
end
