// Secondary-code synchronization from a wrong start

// Put the carrier of a satellite at a phase in cycles at an antenna 0 sample, as the lanes see it after the front end
function automatic void place_carrier(int satellite, longint n, real cycles);
  kg_b1c_satellite sv = env.generator.satellites[satellite];
  longint k = n + env.antenna_offset[0];
  real t = env.generator.sample_time(0, k) - env.generator.antenna_delay_s[0];
  real mix = REAL_IF_INPUT ? real'(((env.antenna_offset[0] % 4) + 4) % 4) / 4.0 : 0.0;
  real phase = cycles - mix - sv.doppler_hz * t - 0.5 * sv.doppler_rate_hz_s * t * t;
  sv.carrier_phase0 = phase - $floor(phase);
endfunction

// Transmit time of a measurement against the generator, in chips over the whole secondary period
function automatic real transmit_error(int satellite, longint n, int sec, int chip, int unsigned frac);
  kg_truth_t truth = env.generator.truth(satellite, 0, n + env.antenna_offset[0]);
  real period = real'(PRIMARY_LEN) * SECONDARY_LEN;
  real seen = real'(sec) * PRIMARY_LEN + real'(chip) + real'(frac) / 4294967296.0;
  real error = seen - (real'(truth.secondary_index) * PRIMARY_LEN + real'(truth.chip) + truth.chip_fraction);
  if (error > period / 2) error -= period;
  if (error < -period / 2) error += period;
  return error;
endfunction

if (1) begin : top_sec_sync
  bit selected = kg_tb_test_pkg::picked("top_sec_sync");

  localparam int CHANNEL = 5;
  localparam int SIGNS = 16;
  localparam int CHECKED_AFTER_SYNC = 5;
  localparam int MEASURED_AFTER_SYNC = 3;
  localparam longint HALF_EPOCH = SAMPLE_RATE_HZ / 200;

  int satellite;
  longint locked_at = -1;
  longint sync_dump = -1;
  int after_sync;
  int symbols_after_sync;
  int measured_after_sync;
  bit polarity_before;
  bit inverted_before;

  // Print the code error of a record within the primary period and where the generator puts its last sample
  function automatic void trace_record(track_record_t record);
    longint sample = longint'({record.sample_hi, record.sample_lo});
    kg_truth_t middle = truth_at(satellite, 0, sample - HALF_EPOCH, 0.0);
    kg_truth_t last = truth_at(satellite, 0, sample - 1, 0.0);
    real error = env.truth_error(CHANNEL, satellite, sample - 1);
    error -= real'(PRIMARY_LEN) * $floor(error / real'(PRIMARY_LEN) + 0.5);
    $display("[%0d] dump at %0d: sec %0d, code %.4f chip from the generator, which puts the middle in sec %0d and %s",
             env.cycle, sample, record.sec_idx, error, middle.secondary_index,
             last.secondary_index == middle.secondary_index ? "the last sample there too" : $sformatf(
             "the last sample in sec %0d", last.secondary_index));
  endfunction

  // Find the dump that applies the synchronizer result, before the model consumes it
  function automatic longint find_sync();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      if (int'(record.channel) != CHANNEL || record.flags[FLAG_DISCARDED]) continue;
      if (record.track_state == TRACK_LOCKED && locked_at < 0) begin
        locked_at = sample;
        $display("[%0d] channel %0d locked at sample %0d", env.cycle, CHANNEL, locked_at);
      end
      if (record.flags[FLAG_SEC_SYNC]) return sample;
      if (locked_at >= 0) begin
        automatic kg_truth_t truth = truth_at(satellite, 0, sample - HALF_EPOCH, 0.0);
        polarity_before = record.flags[FLAG_POLARITY];
        inverted_before = (record.pilot_i < 0) != truth.secondary_chip;
        trace_record(record);
      end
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
      automatic real error;
      if (int'(record.channel) != CHANNEL || record.flags[FLAG_DISCARDED] || sample <= sync_dump) continue;
      trace_record(record);

      // Compare labels at the middle of the epoch
      // The last sample of an interval lies within one sample of the next code epoch, so the generator
      // has moved on to the next secondary chip there whenever the replica trails the signal by more than
      // that (0.025 chip in survey). The code phase at that sample is checked to a quarter chip instead.
      truth = truth_at(satellite, 0, sample - HALF_EPOCH, 0.0);
      inverted = (record.pilot_i < 0) != truth.secondary_chip;
      error = env.truth_error(CHANNEL, satellite, sample - 1);
      env.check(error < 0.25 && error > -0.25, $sformatf(
                "dump at %0d: code phase %.4f chip from the generator over the full period", sample, error));
      env.check(
          int'(record.sec_idx) == truth.secondary_index && record.sec_chip == truth.secondary_chip &&
                  record.flags[FLAG_POLARITY] && inverted && record.flags[FLAG_SEC_SYNC],
          $sformatf(
          "dump at %0d: sec %0d chip %0d polarity %0d sync %0d (generator %0d %0d, prompt inverted %0d)",
          sample,
          record.sec_idx,
          record.sec_chip,
          record.flags[FLAG_POLARITY],
          record.flags[FLAG_SEC_SYNC],
          truth.secondary_index,
          truth.secondary_chip,
          inverted
          ));
      if (record.flags[FLAG_SYMBOL]) begin
        env.check((record.soft_symbol < 0) == truth.symbol, $sformatf(
                  "soft symbol %0d at %0d, generator symbol %0d", record.soft_symbol, sample, truth.symbol));
        symbols_after_sync++;
      end
      after_sync++;
    end
  endfunction

  // Transmit time of every measurement after the sync, and the same record one secondary chip off
  function automatic void check_measurements();
    foreach (env.meas_entries[i]) begin
      automatic meas_record_t record = meas_record_t'(env.meas_entries[i].entry);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      automatic real error;
      automatic real error_next;
      automatic real error_previous;
      if (int'(record.channel) != CHANNEL || sample <= sync_dump + env.apply_delay) continue;
      error = transmit_error(satellite, sample, int'(record.sec_idx), int'(record.chip_idx), record.code_frac);
      error_next = transmit_error(satellite, sample, (int'(record.sec_idx) + 1) % SECONDARY_LEN,
                                  int'(record.chip_idx), record.code_frac);
      error_previous = transmit_error(
          satellite,
          sample,
          (int'(record.sec_idx) + SECONDARY_LEN - 1) % SECONDARY_LEN,
          int'(record.chip_idx),
          record.code_frac
      );
      env.check(error < 0.25 && error > -0.25, $sformatf(
                "measurement at %0d: sec %0d chip %0d, %.4f chip from the generator's transmit time",
                sample,
                record.sec_idx,
                record.chip_idx,
                error
                ));
      env.check(!(error_next < 0.25 && error_next > -0.25) && !(error_previous < 0.25 && error_previous > -0.25),
                $sformatf(
                "measurement at %0d one secondary chip off: %.1f and %.1f chip", sample, error_next, error_previous));
      measured_after_sync++;
    end
  endfunction

  initial
    if (selected) begin
      automatic logic [31:0] value;
      automatic longint n;
      automatic int max_ms = 400;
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
      sv.doppler_hz = real'(env.random.range(-300, 300)) + 0.25;
      env.quiet = 1'b1;
      env.power_up();
      env.wait_codegen_ready(300_000);
      env.read("LOOP_APPLY_DELAY", value);
      env.apply_delay = int'(value[15:0]);
      env.setup_rings(4096);
      env.calibrate(0);

      // Sync on every 16 error-free signs, so a second exact match in the other 3,599 scores is the only failure
      env.write("LOOP_SYNC_CTRL", (1 << env.shift("LOOP_SYNC_CTRL_ENABLE")) | (SIGNS << env.shift(
                "LOOP_SYNC_CTRL_SIGNS")) | (SIGNS << env.shift("LOOP_SYNC_CTRL_THRESHOLD")) | (1 << env.shift(
                "LOOP_SYNC_CTRL_MARGIN")));
      env.write("IRQ_ENABLE", 1 << IRQ_SEC_SYNC);

      // Start half a carrier cycle off and on a wrong secondary index
      env.read_sample(n);
      place_carrier(satellite, n + 500, 0.5);
      truth = env.generator.truth(satellite, 0, n + 2000 + env.antenna_offset[0]);
      wrong_sec = (truth.secondary_index + env.random.range(1, SECONDARY_LEN - 1)) % SECONDARY_LEN;
      env.start_channel(CHANNEL, 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                        wrong_sec, int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)), sv.data_w,
                        sv.data_p, sv.pilot_w, sv.pilot_p, sv.secondary_w, sv.secondary_p);
      $display("[%0d] carrier half a cycle off, secondary index %0d instead of %0d", env.cycle, wrong_sec,
               truth.secondary_index);
      env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 100);

      // Track until the result applies and enough records follow it
      while (elapsed_ms < max_ms && (after_sync < CHECKED_AFTER_SYNC || measured_after_sync < MEASURED_AFTER_SYNC)) begin
        env.samples(SAMPLE_RATE_HZ / 1000);
        elapsed_ms++;
        if (sync_dump < 0) begin
          sync_dump = find_sync();
          if (sync_dump >= 0) begin
            code = env.models[CHANNEL].code_state(sync_dump - HALF_EPOCH);
            truth = truth_at(satellite, 0, sync_dump - HALF_EPOCH, 0.0);
            expected_offset = (truth.secondary_index - code.sec + SECONDARY_LEN) % SECONDARY_LEN;
            env.read("LOOP_SYNC_LAST", value);
            offset = int'((value >> env.shift("LOOP_SYNC_LAST_OFFSET")) & 32'h7FF);
            env.check(int'(value[5:0]) == CHANNEL && value[env.shift("LOOP_SYNC_LAST_FOUND")] && value[env.shift(
                      "LOOP_SYNC_LAST_POLARITY")] && offset == expected_offset, $sformatf(
                      "sync result %h: offset %0d polarity %0d, expected %0d and 1",
                      value,
                      offset,
                      value[env.shift(
                          "LOOP_SYNC_LAST_POLARITY"
                      )],
                      expected_offset
                      ));
            env.models[CHANNEL].adjust_secondary(sync_dump + env.apply_delay, offset);
            env.read("IRQ_STATUS", value);
            env.check(value[IRQ_SEC_SYNC] && env.irq, $sformatf("sync interrupt, status %h", value));
            env.read("LOOP_SYNC_COUNTS", value);
            $display("[%0d] sync applied by the dump at %0d, offset %0d, %0d found and %0d failed", env.cycle,
                     sync_dump, offset, value[15:0], value[31:16]);
            $display("[%0d] before the sync: polarity flag %0d, prompt inverted %0d", env.cycle, polarity_before,
                     inverted_before);
          end
        end
        if (sync_dump >= 0) begin
          check_after_sync();
          check_measurements();
        end
        env.drain(1'b0);
        if (elapsed_ms % 20 == 0) begin
          $display("[%0d] %0d ms: %0d tracking and %0d measurement records checked, %0d failed", env.cycle,
                   elapsed_ms, env.track_checked, env.meas_checked, env.failed);
        end
      end
      env.check(locked_at >= 0 && sync_dump >= 0, $sformatf(
                "lock at %0d and sync at %0d within %0d ms", locked_at, sync_dump, elapsed_ms));
      env.check(after_sync >= CHECKED_AFTER_SYNC && measured_after_sync >= MEASURED_AFTER_SYNC, $sformatf(
                "%0d records, %0d symbols and %0d measurements checked after the sync",
                after_sync,
                symbols_after_sync,
                measured_after_sync
                ));

      // Check the model's code phase over the full period
      error = env.truth_error(CHANNEL, satellite, env.interval_start[CHANNEL]);
      env.check(error < 0.25 && error > -0.25, $sformatf(
                "code phase %.4f chip from the truth over the full period", error));
      $display("top_sec_sync: %0d ms of sample time", elapsed_ms);
      env.finish();
    end
end
