// Handoff, dump records and measurements at the top level

if (1) begin : top_track
  bit selected = kg_tb_test_pkg::picked("top_track");

  localparam int RUN_QUARTERS = 10;
  localparam int EPOCH_CHANNEL = 2;
  localparam int SECOND_CHANNEL = 9;

  // Look for the epoch channel's records on the reference sample before the model consumes them
  task automatic scan_epoch_records(longint reference, int epoch_sec, inout bit seen_meas, inout bit seen_dump);
    foreach (env.meas_entries[i]) begin
      automatic meas_record_t record = meas_record_t'(env.meas_entries[i].entry);
      if (int'(record.channel) == EPOCH_CHANNEL && longint'({record.sample_hi, record.sample_lo}) == reference) begin
        seen_meas = 1'b1;
        env.check(
            record.chip_idx == 0 && record.code_frac == 0 && record.ms_idx == 0 && int'(record.sec_idx) == epoch_sec,
            $sformatf(
            "code epoch on the measurement sample: chip %0d frac %h ms %0d sec %0d",
            record.chip_idx,
            record.code_frac,
            record.ms_idx,
            record.sec_idx
            ));
      end
    end
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (int'(record.channel) == EPOCH_CHANNEL && longint'({record.sample_hi, record.sample_lo}) == reference) begin
        seen_dump = 1'b1;
        env.check(record.flags[FLAG_EPOCH] && record.ms_idx == 9 && int'(record.sec_idx) == (epoch_sec + 1799) % 1800,
                  $sformatf(
                  "dump on the measurement sample: epoch %0d ms %0d sec %0d",
                  record.flags[FLAG_EPOCH],
                  record.ms_idx,
                  record.sec_idx
                  ));
      end
    end
  endtask

  initial if (selected) begin
    automatic int first_satellite;
    automatic int second_satellite;
    automatic longint n;
    automatic longint reference;
    automatic int epoch_sec;
    automatic bit seen_meas = 1'b0;
    automatic bit seen_dump = 1'b0;
    automatic logic [31:0] value;
    automatic int second_antenna = NUM_ANTENNAS - 1;

    env.setup("top_track", 3_000_000);
    first_satellite = env.add_satellite(45.0, 5121, PRIMARY_N);
    second_satellite = env.add_satellite(45.0);
    env.quiet = 1'b1;

    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    if (NUM_ANTENNAS > 1) env.calibrate(1);

    // Two channels on satellites and one placed on a code epoch
    env.read_sample(n);
    reference = n + 3000;
    epoch_sec = env.random.range(1, 1799);
    env.start_on_satellite(0, first_satellite, 0, reference);
    env.start_on_satellite(SECOND_CHANNEL, second_satellite, second_antenna, reference);
    env.start_channel(EPOCH_CHANNEL, 0, reference, 0, 0, epoch_sec, env.random.range(100_000, 4_000_000),
                      env.generator.satellites[1].data_w, env.generator.satellites[1].data_p,
                      env.generator.satellites[1].pilot_w, env.generator.satellites[1].pilot_p,
                      env.generator.satellites[1].secondary_w, env.generator.satellites[1].secondary_p);
    env.enable_measurements(reference, 2000);

    // Run and check records as they arrive
    for (int quarter = 1; quarter <= RUN_QUARTERS; quarter++) begin
      env.samples(SAMPLE_RATE_HZ / 4000);
      scan_epoch_records(reference, epoch_sec, seen_meas, seen_dump);
      env.drain(1'b1);
      $display("[%0d] %0d.%0d ms: %0d tracking and %0d measurement records checked, %0d failed", env.cycle,
               quarter / 4, (quarter % 4) * 25, env.track_checked, env.meas_checked, env.failed);
    end
    // No dump older than the update delay is still without its record
    env.read_sample(n);
    env.drain(1'b1);
    begin
      automatic int channels[3] = '{0, SECOND_CHANNEL, EPOCH_CHANNEL};
      foreach (channels[i]) begin
        automatic int c = channels[i];
        automatic longint pending = env.models[c].next_dump(env.interval_start[c]);
        env.check(pending > n - 2 * env.apply_delay, $sformatf(
                  "channel %0d: next dump at %0d has no record yet at sample %0d", c, pending, n));
      end
    end
    env.check(seen_meas, "measurement record on the code epoch sample");
    env.check(seen_dump, "dump record on the code epoch sample");

    // Handoff against the generator at the start sample and now
    begin
      automatic int channels  [2] = '{0, SECOND_CHANNEL};
      automatic int satellites[2] = '{first_satellite, second_satellite};
      foreach (channels[i]) begin
        automatic int  c = channels[i];
        automatic real start_error;
        automatic real final_error;
        env.check(env.models[c].start_known, $sformatf("channel %0d start sample known", c));
        if (!env.models[c].start_known) continue;
        start_error = env.truth_error(c, satellites[i], env.models[c].start_sample);
        final_error = env.truth_error(c, satellites[i], env.interval_start[c]);
        $display("[%0d] channel %0d code phase error %.5f chip at its start, %.5f chip at its last dump", env.cycle, c,
                 start_error, final_error);
        env.check(start_error < 0.01 && start_error > -0.01, $sformatf(
                  "channel %0d starts %.4f chip from the true code phase", c, start_error));
        env.check(final_error < 0.1 && final_error > -0.1, $sformatf(
                  "channel %0d is %.4f chip from the true code phase at its last dump", c, final_error));
      end
    end

    // Every channel dumped every millisecond and was measured every epoch
    begin
      automatic int channels[3] = '{0, SECOND_CHANNEL, EPOCH_CHANNEL};
      foreach (channels[i]) begin
        automatic int c = channels[i];
        env.check(env.track_count[c] >= RUN_QUARTERS / 4 - 1, $sformatf(
                  "channel %0d gave %0d tracking records", c, env.track_count[c]));
        env.check(env.meas_count[c] >= 10, $sformatf("channel %0d gave %0d measurement records", c, env.meas_count[c]));
      end
    end

    // Counters stay clean
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      env.read("RING_STATUS", value, ring);
      env.check(value == 0, $sformatf("ring %0d status %h", ring, value));
    end
    env.read("FE_OVERFLOW", value, 0);
    env.check(value == 0, $sformatf("antenna 0 overflow count %0d", value));
    env.read("RING_WRITE_INDEX", value, RING_TRACK);
    env.check(int'(value) == env.ring_next_index[RING_TRACK] && env.writeback_value[RING_TRACK] == int'(value),
              $sformatf(
              "tracking ring write index %0d, write-back %0d, monitor %0d",
              value,
              env.writeback_value[RING_TRACK],
              env.ring_next_index[RING_TRACK]
              ));
    env.finish();
  end
end
