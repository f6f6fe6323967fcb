// Secondary-code synchronization from a wrong start

if (1) begin : top_sec_sync
  bit selected = kg_tb_test_pkg::picked("top_sec_sync");

  localparam int CHANNEL = 5;
  localparam int SIGNS = 24;
  localparam int CHECKED_AFTER_SYNC = 6;

  int satellite;
  longint locked_at = -1;
  longint sync_dump = -1;
  int after_sync;
  int symbols_after_sync;

  // Find the dump that applies the synchronizer result, before the model consumes it
  function automatic longint find_sync();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (int'(record.channel) != CHANNEL || record.flags[FLAG_DISCARDED]) continue;
      if (record.track_state == TRACK_LOCKED && locked_at < 0) begin
        locked_at = longint'({record.sample_hi, record.sample_lo});
        $display("[%0d] channel %0d locked at sample %0d", env.cycle, CHANNEL, locked_at);
      end
      if (record.flags[FLAG_SEC_SYNC]) return longint'({record.sample_hi, record.sample_lo});
    end
    return -1;
  endfunction

  // Labels, polarity and soft symbols of a record after the sync against the generator
  function automatic void check_after_sync();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      automatic kg_truth_t truth;
      automatic bit inverted;
      if (int'(record.channel) != CHANNEL || record.flags[FLAG_DISCARDED] || sample <= sync_dump) continue;
      truth = truth_at(satellite, 0, sample - 1, 0.0);
      inverted = (record.pilot_i < 0) != truth.secondary_chip;
      env.check(int'(record.sec_idx) == truth.secondary_index && record.sec_chip == truth.secondary_chip &&
                    record.flags[FLAG_POLARITY] == inverted, $sformatf(
                "dump at %0d: sec %0d chip %0d polarity %0d (generator %0d %0d %0d)", sample, record.sec_idx,
                record.sec_chip, record.flags[FLAG_POLARITY], truth.secondary_index, truth.secondary_chip, inverted));
      if (record.flags[FLAG_SYMBOL]) begin
        env.check((record.soft_symbol < 0) == truth.symbol, $sformatf(
                  "soft symbol %0d at %0d, generator symbol %0d", record.soft_symbol, sample, truth.symbol));
        symbols_after_sync++;
      end
      after_sync++;
    end
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic int max_ms = 600;
    automatic int elapsed_ms = 0;
    automatic int wrong_sec;
    automatic int expected_offset;
    automatic int offset;
    automatic real error;
    automatic kg_truth_t truth;
    automatic kg_b1c_satellite sv;
    automatic kg_code_state_t code;

    if ($value$plusargs("max_ms=%d", max_ms)) $display("top_sec_sync: run at most %0d ms", max_ms);
    env.setup("top_sec_sync", 2_000_000 + longint'(max_ms) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
    satellite = env.add_satellite(45.0);
    sv = env.generator.satellites[satellite];
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    env.write("LOOP_SYNC_CTRL", (1 << env.shift("LOOP_SYNC_CTRL_ENABLE")) | (SIGNS << env.shift("LOOP_SYNC_CTRL_SIGNS"
              )) | ((SIGNS - 2) << env.shift("LOOP_SYNC_CTRL_THRESHOLD")) | (3 << env.shift("LOOP_SYNC_CTRL_MARGIN")));
    env.write("IRQ_ENABLE", 1 << IRQ_SEC_SYNC);

    // Start on the true code phase with a wrong secondary index
    env.read_sample(n);
    truth = env.generator.truth(satellite, 0, n + 2000 + env.antenna_offset[0]);
    wrong_sec = (truth.secondary_index + env.random.range(1, SECONDARY_LEN - 1)) % SECONDARY_LEN;
    env.start_channel(CHANNEL, 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                      wrong_sec, int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)), sv.data_w, sv.data_p,
                      sv.pilot_w, sv.pilot_p, sv.secondary_w, sv.secondary_p);
    env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 100);

    // Track until the result applies and a few records follow it
    while (elapsed_ms < max_ms && after_sync < CHECKED_AFTER_SYNC) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      elapsed_ms++;
      if (sync_dump < 0) begin
        sync_dump = find_sync();
        if (sync_dump >= 0) begin
          code = env.models[CHANNEL].code_state(sync_dump - 1);
          truth = truth_at(satellite, 0, sync_dump - 1, 0.0);
          expected_offset = (truth.secondary_index - code.sec + SECONDARY_LEN) % SECONDARY_LEN;
          env.read("LOOP_SYNC_LAST", value);
          offset = int'((value >> env.shift("LOOP_SYNC_LAST_OFFSET")) & 32'h7FF);
          env.check(int'(value[5:0]) == CHANNEL && value[env.shift("LOOP_SYNC_LAST_FOUND")] && offset == expected_offset,
                    $sformatf("sync result %h: offset %0d, expected %0d", value, offset, expected_offset));
          env.models[CHANNEL].adjust_secondary(sync_dump + env.apply_delay, offset);
          env.read("IRQ_STATUS", value);
          env.check(value[IRQ_SEC_SYNC] && env.irq, $sformatf("sync interrupt, status %h", value));
          $display("[%0d] sync applied by the dump at %0d, offset %0d", env.cycle, sync_dump, offset);
        end
      end
      if (sync_dump >= 0) check_after_sync();
      env.drain(1'b0);
      if (elapsed_ms % 20 == 0) begin
        $display("[%0d] %0d ms: %0d tracking and %0d measurement records checked, %0d failed", env.cycle, elapsed_ms,
                 env.track_checked, env.meas_checked, env.failed);
      end
    end
    env.check(locked_at >= 0 && sync_dump >= 0, $sformatf("lock at %0d and sync at %0d within %0d ms", locked_at,
                                                          sync_dump, elapsed_ms));
    env.check(after_sync >= CHECKED_AFTER_SYNC, $sformatf("%0d records and %0d symbols checked after the sync",
                                                         after_sync, symbols_after_sync));

    // The transmit time is right to the whole secondary period
    error = env.truth_error(CHANNEL, satellite, env.interval_start[CHANNEL]);
    env.check(error < 0.25 && error > -0.25, $sformatf("code phase %.4f chip from the truth over the full period",
                                                      error));
    env.finish();
  end
end
