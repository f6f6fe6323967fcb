// Pull-in, lock and soft symbols at the top level

if (1) begin : top_lock
  bit selected = kg_tb_test_pkg::picked("top_lock");

  localparam int SYMBOLS_AFTER_LOCK = 6;
  localparam int CHANNELS[2] = '{0, 9};

  int satellites[2];
  bit trace_records;
  int symbol_records[2];
  int symbol_agree[2];
  longint locked_at[2];
  bit polarity_before[2];

  // Compare a symbol record with the generator once polarity is taken from the pilot and its secondary chip.
  // The soft symbol carries the polarity in force before its dump, so take that off first. The truth is read
  // in the middle of the code period, because a replica a sample behind the signal would read the next period
  // at its last sample.
  function automatic void check_symbol(int index, track_record_t record);
    int channel = CHANNELS[index];
    longint middle = longint'({record.sample_hi, record.sample_lo}) - 1 - SAMPLE_RATE_HZ / 200;
    int antenna = env.models[channel].antenna;
    kg_truth_t truth = env.generator.truth(satellites[index], antenna, middle + env.antenna_offset[antenna]);
    int pilot_sign = (record.pilot_i < 0) ? -1 : 1;
    int secondary_sign = truth.secondary_chip ? -1 : 1;
    int polarity = pilot_sign * secondary_sign;
    int soft_sign = ((record.soft_symbol < 0) ^ polarity_before[index]) ? -1 : 1;
    int symbol_sign = truth.symbol ? -1 : 1;
    symbol_records[index]++;
    if (soft_sign * polarity == symbol_sign) begin
      symbol_agree[index]++;
    end else begin
      $display("[%0d] channel %0d symbol at %0d: soft %0d, pilot %0d, polarity before %0d, truth %0d chip %0d",
               env.cycle, channel, middle + 1 + SAMPLE_RATE_HZ / 200, record.soft_symbol, record.pilot_i,
               polarity_before[index], truth.symbol, truth.secondary_chip);
    end
  endfunction

  // Look at the records before the models consume them
  function automatic void scan();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      foreach (CHANNELS[c]) begin
        if (int'(record.channel) != CHANNELS[c] || record.flags[FLAG_DISCARDED]) continue;
        if (record.track_state == TRACK_LOCKED && locked_at[c] < 0) begin
          locked_at[c] = longint'({record.sample_hi, record.sample_lo});
          $display("[%0d] channel %0d locked at sample %0d, C/N0 %.1f dB-Hz", env.cycle, CHANNELS[c], locked_at[c],
                   real'(record.cn0) / 256.0);
        end
        if (record.flags[FLAG_SYMBOL] && record.track_state == TRACK_LOCKED) check_symbol(c, record);
        polarity_before[c] = record.flags[FLAG_POLARITY];
        if (trace_records) begin
          $display("  channel %0d dump %0d: state %0d flags %h pll %0d fll %0d dll %0d rate %0d pilot %0d %0d %0d",
                   CHANNELS[c], {record.sample_hi, record.sample_lo}, record.track_state, record.flags,
                   record.pll_disc, record.fll_disc, record.dll_disc, record.carr_rate, record.pilot_i, record.pilot_q,
                   record.soft_symbol);
        end
      end
    end
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic int elapsed_ms = 0;
    // Allow for pull-in from a random carrier phase, which can take over 100 ms at 10 Hz
    automatic int max_ms = 200;

    env.setup("top_lock", 64'd80_000_000);
    trace_records = $test$plusargs("trace_records");
    if ($value$plusargs("max_ms=%d", max_ms)) $display("top_lock: run at most %0d ms", max_ms);
    satellites[0] = env.add_satellite(45.0);
    satellites[1] = env.add_satellite(45.0);
    locked_at = '{-1, -1};
    polarity_before = '{1'b0, 1'b0};
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    if (NUM_ANTENNAS > 1) env.calibrate(1);
    env.read_sample(n);
    env.start_on_satellite(CHANNELS[0], satellites[0], 0, n + 2000);
    env.start_on_satellite(CHANNELS[1], satellites[1], NUM_ANTENNAS - 1, n + 2000);
    env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 1000);

    // Run until both channels have locked and closed enough symbols
    while (elapsed_ms < max_ms && !(symbol_records[0] >= SYMBOLS_AFTER_LOCK && symbol_records[1] >= SYMBOLS_AFTER_LOCK)) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      elapsed_ms++;
      scan();
      env.drain(elapsed_ms < 20);
      if (elapsed_ms % 10 == 0) begin
        foreach (CHANNELS[c]) begin
          automatic
          chan_status_t
          status = env.models[CHANNELS[c]].status_at(
              env.interval_start[CHANNELS[c]] + env.apply_delay
          );
          $display("[%0d] channel %0d: state %0d, PLL %0d FLL %0d code %0d, C/N0 %.1f dB-Hz", env.cycle, CHANNELS[c],
                   status.state, status.pll_lock, status.fll_lock, status.code_lock, real'(status.cn0) / 256.0);
        end
      end
      if (elapsed_ms % 5 == 0) begin
        $display("[%0d] %0d ms: %0d tracking and %0d measurement records checked, %0d symbols, %0d failed", env.cycle,
                 elapsed_ms, env.track_checked, env.meas_checked, symbol_records[0] + symbol_records[1], env.failed);

        // Flush the progress, which Verilator would hold until the end of the run
        $fflush();
      end
    end

    foreach (CHANNELS[c]) begin
      automatic int  channel = CHANNELS[c];
      automatic real code_error = env.truth_error(channel, satellites[c], env.interval_start[channel]);
      env.check(locked_at[c] >= 0, $sformatf("channel %0d reached TRACK_LOCKED", channel));
      env.check(
          symbol_records[c] >= SYMBOLS_AFTER_LOCK && symbol_agree[c] == symbol_records[c], $sformatf(
          "channel %0d soft symbols: %0d of %0d agree with the generator", channel, symbol_agree[c], symbol_records[c]
          ));
      env.check(code_error < 0.05 && code_error > -0.05, $sformatf(
                "channel %0d code phase %.4f chip from the truth after lock", channel, code_error));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    env.finish();
  end
end
