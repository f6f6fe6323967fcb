// Generation changes while sync requests queue

if (1) begin : top_sync_gen
  bit selected = kg_tb_test_pkg::picked("top_sync_gen");

  localparam int COUNT = 4;
  localparam int CANDIDATES = 8;
  localparam int SIGNS = 16;
  localparam int SEARCH_CYCLES = SECONDARY_LEN + SIGNS + 24;
  localparam longint HALF_EPOCH = SAMPLE_RATE_HZ / 200;

  // The first four candidates to lock, in the order of their code epochs and so of their requests
  int channels[COUNT] = '{-1, -1, -1, -1};
  localparam int FIRST = 0;
  localparam int STOPPED = 1;
  localparam int KEPT = 2;
  localparam int RESTARTED = 3;

  int satellites[COUNT];
  int candidate_satellites[CANDIDATES];
  bit candidate_locked[CANDIDATES];
  logic [31:0] results[COUNT];
  bit have_result[COUNT];
  longint result_cycles[COUNT];
  bit expect_found[COUNT];
  int expect_offset[COUNT];
  longint sync_dump[COUNT];
  int checked_after[COUNT];
  int restart_records;
  int stopped_live;
  int restart_gen;
  bit stop_done;

  function automatic int index_of(int channel);
    foreach (channels[i]) if (channels[i] == channel) return i;
    return -1;
  endfunction

  // Follow lock, the applying dumps and the records that must not move
  function automatic void scan();
    foreach (env.track_entries[e]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[e].entry);
      automatic int i = index_of(int'(record.channel));
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      if (record.flags[FLAG_DISCARDED]) continue;
      if (record.channel >= 1 && record.channel <= CANDIDATES && record.track_state == TRACK_LOCKED) begin
        candidate_locked[record.channel-1] = 1'b1;
      end
      if (i < 0) continue;

      // Apply the result to the model before the record is checked against it
      if (record.flags[FLAG_SEC_SYNC] && sync_dump[i] < 0 && (i == FIRST || i == KEPT)) begin
        sync_dump[i] = sample;
        env.models[channels[i]].adjust_secondary(sample + env.apply_delay, expect_offset[i]);
        $display("[%0d] channel %0d applies its result on the dump at %0d", env.cycle, channels[i], sample);
      end else if (sync_dump[i] >= 0 && sample > sync_dump[i]) begin
        // Compare labels at the middle of the epoch
        // The generator can already be in the next secondary chip at the last sample of the interval, as the
        // replica may trail the signal by part of a sample. The code phase there is checked to a quarter chip.
        automatic kg_truth_t truth = truth_at(satellites[i], 0, sample - HALF_EPOCH, 0.0);
        automatic real error = env.truth_error(channels[i], satellites[i], sample - 1);
        env.check(error < 0.25 && error > -0.25, $sformatf(
                  "channel %0d dump at %0d after its sync: code phase %.4f chip from the generator over the full period",
                  channels[i],
                  sample,
                  error
                  ));
        env.check(
            int'(record.sec_idx) == truth.secondary_index && record.sec_chip == truth.secondary_chip &&
                record.flags[FLAG_SEC_SYNC],
            $sformatf(
            "channel %0d dump at %0d after its sync: sec %0d chip %0d flag %0d, generator %0d %0d",
            channels[i],
            sample,
            record.sec_idx,
            record.sec_chip,
            record.flags[FLAG_SEC_SYNC],
            truth.secondary_index,
            truth.secondary_chip
            ));
        checked_after[i]++;
      end

      // Catch a stale result taken by a stopped or restarted channel
      if (i == STOPPED && stop_done) stopped_live++;
      if (i == RESTARTED && int'(record.gen) == restart_gen) begin
        env.check(!record.flags[FLAG_SEC_SYNC], $sformatf(
                  "restarted channel %0d dump at %0d without sec_sync", channels[i], sample));
        restart_records++;
      end
    end
  endfunction

  // Expected result from the generator's secondary code, assuming no sign errors
  function automatic void predict(int i, longint request_dump);
    automatic kg_b1c_satellite sv = env.generator.satellites[satellites[i]];
    automatic kg_truth_t truth = truth_at(satellites[i], 0, request_dump - HALF_EPOCH, 0.0);
    automatic kg_code_state_t code = env.models[channels[i]].code_state(request_dump - HALF_EPOCH);
    automatic int first = (truth.secondary_index - (SIGNS - 1) + SECONDARY_LEN) % SECONDARY_LEN;
    automatic int second = 0;
    for (int shift = 1; shift < SECONDARY_LEN; shift++) begin
      automatic int agree = 0;
      for (int k = 0; k < SIGNS; k++) begin
        agree += int'(sv.secondary_chips[(first + k) % SECONDARY_LEN] ==
                  sv.secondary_chips[(first + k + shift) % SECONDARY_LEN]);
      end
      if (agree > second) second = agree;
      if (SIGNS - agree > second) second = SIGNS - agree;
    end
    expect_found[i]  = (SIGNS - second) >= 1;
    expect_offset[i] = (truth.secondary_index - code.sec + SECONDARY_LEN) % SECONDARY_LEN;
    $display("[%0d] channel %0d request from the dump at %0d: runner-up %0d of %0d, offset %0d", env.cycle,
             channels[i], request_dump, second, SIGNS, expect_offset[i]);
  endfunction

  task automatic commit(int channel, string operation);
    env.write("CMD_COMMIT", (channel << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command(operation) << env.shift(
              "CMD_COMMIT_OP")));
    env.wait_command_taken();
  endtask

  // Start on the true code phase with a secondary index that is off by a random amount
  task automatic start_wrong_secondary(int channel, int satellite);
    automatic longint n;
    automatic kg_truth_t truth;
    automatic kg_b1c_satellite sv = env.generator.satellites[satellite];
    env.read_sample(n);
    truth = env.generator.truth(satellite, 0, n + 2000 + env.antenna_offset[0]);
    // Keep the test's own loop gains through pull-in, as the loop specification asks of host starts
    env.write("LOOP_PULLIN", 0);
    env.start_channel(channel, 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                      (truth.secondary_index + env.random.range(1, SECONDARY_LEN - 1)) % SECONDARY_LEN,
                      int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)), sv.data_w, sv.data_p, sv.pilot_w,
                      sv.pilot_p, sv.secondary_w, sv.secondary_p);
  endtask

  function automatic int count_locked();
    int count = 0;
    foreach (candidate_locked[k]) count += candidate_locked[k];
    return count;
  endfunction

  initial
    if (selected) begin
      automatic logic [31:0] value;
      automatic logic [31:0] last_value;
      automatic logic [31:0] found_before;
      automatic logic [31:0] stale_before;
      automatic longint n;
      automatic longint epoch;
      automatic longint next_drain;
      automatic longint stop_cycles[COUNT];
      automatic int max_ms = 500;
      automatic int elapsed_ms = 0;
      automatic int seen = 0;
      automatic int found_count = 0;
      automatic real base_phase;
      automatic real base_doppler;

      if ($value$plusargs("max_ms=%d", max_ms)) $display("top_sync_gen: run at most %0d ms", max_ms);
      env.setup("top_sync_gen", 2_000_000 + longint'(max_ms) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);

      // Place the satellites 0.6 chip apart with nearly equal Doppler, so all requests meet in one search
      foreach (candidate_satellites[k]) begin
        candidate_satellites[k] = env.add_satellite(45.0);
        if (k == 0) begin
          base_phase   = env.generator.satellites[candidate_satellites[0]].code_phase0;
          base_doppler = env.generator.satellites[candidate_satellites[0]].doppler_hz;
        end
        env.generator.satellites[candidate_satellites[k]].code_phase0 = base_phase - 0.6 * real'(k);
        env.generator.satellites[candidate_satellites[k]].doppler_hz  = base_doppler + 20.0 * real'(k);
      end
      foreach (sync_dump[i]) sync_dump[i] = -1;
      restart_gen = -1;
      env.quiet   = 1'b1;
      env.power_up();
      env.wait_codegen_ready(300_000);
      env.read("LOOP_APPLY_DELAY", value);
      env.apply_delay = int'(value[15:0]);
      env.setup_rings(4096);
      env.calibrate(0);

      // Lock every channel with sync off
      env.write("LOOP_SYNC_CTRL", (SIGNS << env.shift("LOOP_SYNC_CTRL_SIGNS")) | (SIGNS << env.shift(
                "LOOP_SYNC_CTRL_THRESHOLD")) | (1 << env.shift("LOOP_SYNC_CTRL_MARGIN")));
      foreach (candidate_satellites[k]) start_wrong_secondary(k + 1, candidate_satellites[k]);
      while (elapsed_ms < max_ms && count_locked() < COUNT) begin
        env.samples(SAMPLE_RATE_HZ / 1000);
        elapsed_ms++;
        scan();
        env.drain(1'b0);
        if (elapsed_ms % 10 == 0) begin
          $display("[%0d] %0d ms: %0d of %0d candidates locked, %0d records checked, %0d failed", env.cycle,
                   elapsed_ms, count_locked(), CANDIDATES, env.track_checked, env.failed);
        end
      end
      env.check(count_locked() >= COUNT, $sformatf("%0d channels locked within %0d ms", count_locked(), elapsed_ms));

      // Keep the first four to lock and stop the others
      foreach (candidate_locked[k]) begin
        automatic int taken = 0;
        foreach (channels[i]) taken += channels[i] >= 0;
        if (candidate_locked[k] && taken < COUNT) begin
          channels[taken]   = k + 1;
          satellites[taken] = candidate_satellites[k];
        end else begin
          commit(k + 1, "STOP");
        end
      end
      env.core_cycles(20_000);
      scan();
      env.drain(1'b0);
      foreach (candidate_locked[k]) begin
        if (!(k + 1 inside {channels})) env.expected_gen[k+1] = (env.expected_gen[k+1] + 1) % 256;
      end
      $display("[%0d] channels %0d %0d %0d %0d kept in the order of their epochs", env.cycle, channels[0],
               channels[1], channels[2], channels[3]);

      // Enable sync halfway between epochs, so every channel collects from the same epoch
      env.read_sample(n);
      epoch = env.models[channels[FIRST]].next_dump(n);
      env.samples(epoch - n + SAMPLE_RATE_HZ / 200);
      scan();
      env.drain(1'b0);
      env.read("LOOP_SYNC_COUNTS", found_before);
      env.read("LOOP_SYNC_STALE", stale_before);
      env.read("LOOP_SYNC_LAST", last_value);
      env.write("LOOP_SYNC_CTRL", (1 << env.shift("LOOP_SYNC_CTRL_ENABLE")) | (SIGNS << env.shift(
                "LOOP_SYNC_CTRL_SIGNS")) | (SIGNS << env.shift("LOOP_SYNC_CTRL_THRESHOLD")) | (1 << env.shift(
                "LOOP_SYNC_CTRL_MARGIN")));
      $display("[%0d] sync enabled, %0d signs, requests expected after the epoch near %0d", env.cycle, SIGNS,
               epoch + longint'(SIGNS) * SAMPLE_RATE_HZ / 100);

      // Watch every result; stop one channel while its search runs and one while its request waits
      next_drain = env.cycle + SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE;
      while (seen < COUNT && elapsed_ms < max_ms) begin
        env.read("LOOP_SYNC_LAST", value);
        if (value != last_value) begin
          automatic int i = index_of(int'(value[5:0]));
          last_value = value;
          $display("[%0d] result %h: channel %0d gen %0d found %0d offset %0d", env.cycle, value, value[5:0],
                   value[15:8], value[6], value[26:16]);
          env.check(i == seen, $sformatf(
                    "result %0d is from channel %0d, in the order of the epochs", seen, value[5:0]));
          if (i >= 0) begin
            results[i] = value;
            have_result[i] = 1'b1;
            result_cycles[i] = env.cycle;
          end
          seen++;
          if (i == FIRST) begin
            commit(channels[STOPPED], "STOP");
            stop_cycles[STOPPED] = env.cycle;
            commit(channels[RESTARTED], "STOP");
            stop_cycles[RESTARTED] = env.cycle;
            $display(
                "[%0d] STOP of channel %0d taken %0d cycles and of channel %0d %0d cycles after the first result",
                env.cycle, channels[STOPPED], stop_cycles[STOPPED] - result_cycles[FIRST], channels[RESTARTED],
                stop_cycles[RESTARTED] - result_cycles[FIRST]);
          end
        end
        if (env.cycle >= next_drain) begin
          next_drain += SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE;
          elapsed_ms++;
          scan();
          env.drain(1'b0);
          if (elapsed_ms % 10 == 0)
            $display(
                "[%0d] %0d ms: %0d results, %0d records checked, %0d failed",
                env.cycle,
                elapsed_ms,
                seen,
                env.track_checked,
                env.failed
            );
        end
      end
      env.check(seen == COUNT, $sformatf("%0d results within %0d ms", seen, elapsed_ms));

      // The stopped channel's search ran and the restarted channel's request waited at its STOP
      env.check(
          seen == COUNT && result_cycles[STOPPED] - result_cycles[FIRST] <= SEARCH_CYCLES + 200 &&
              stop_cycles[STOPPED] < result_cycles[STOPPED],
          $sformatf(
          "STOP of channel %0d while its search ran: first result at %0d, STOP taken at %0d, its result at %0d",
          channels[STOPPED],
          result_cycles[FIRST],
          stop_cycles[STOPPED],
          result_cycles[STOPPED]
          ));
      env.check(
          seen == COUNT && stop_cycles[RESTARTED] < result_cycles[KEPT] &&
              result_cycles[RESTARTED] - result_cycles[KEPT] <= SEARCH_CYCLES + 200,
          $sformatf(
          "STOP of channel %0d while its request waited: STOP taken at %0d, results at %0d and %0d",
          channels[RESTARTED],
          stop_cycles[RESTARTED],
          result_cycles[KEPT],
          result_cycles[RESTARTED]
          ));

      // Let the records of the requesting dumps arrive, then raise the generations
      env.core_cycles(20_000);
      scan();
      env.drain(1'b0);
      env.expected_gen[channels[STOPPED]] = (env.expected_gen[channels[STOPPED]] + 1) % 256;
      env.expected_gen[channels[RESTARTED]] = (env.expected_gen[channels[RESTARTED]] + 1) % 256;
      stop_done = 1'b1;
      foreach (channels[i]) begin
        if (i == FIRST || i == KEPT) begin
          predict(i, env.interval_start[channels[i]]);
          found_count += expect_found[i];
          env.check(
              have_result[i] && results[i][6] == expect_found[i] &&
                  (!expect_found[i] || int'(results[i][26:16]) == expect_offset[i]),
              $sformatf(
              "channel %0d result %h: found %0d offset %0d expected",
              channels[i],
              results[i],
              expect_found[i],
              expect_offset[i]
              ));
        end
      end
      start_wrong_secondary(channels[RESTARTED], satellites[RESTARTED]);
      restart_gen = env.expected_gen[channels[RESTARTED]];

      // Track on until the kept channels have applied their results
      for (int ms = 0; ms < 40 && elapsed_ms < max_ms; ms++) begin
        env.samples(SAMPLE_RATE_HZ / 1000);
        elapsed_ms++;
        scan();
        env.drain(1'b0);
      end

      // Counters: two live results, two stale ones
      env.read("LOOP_SYNC_COUNTS", value);
      env.check(
          value[15:0] - found_before[15:0] == 16'(found_count) &&
              value[31:16] - found_before[31:16] == 16'(2 - found_count),
          $sformatf("LOOP_SYNC_COUNTS %h after %h, %0d found expected", value, found_before, found_count));
      env.read("LOOP_SYNC_STALE", value);
      env.check(value[15:0] - stale_before[15:0] == 16'd2, $sformatf(
                "LOOP_SYNC_STALE %h after %h, two stale expected", value, stale_before));
      foreach (channels[i]) begin
        if (i == FIRST || i == KEPT) begin
          env.check(!expect_found[i] || checked_after[i] >= 2, $sformatf(
                    "channel %0d: %0d records checked after its sync", channels[i], checked_after[i]));
        end
      end
      env.check(
          restart_records >= 10, $sformatf(
          "restarted channel %0d: %0d records kept its own secondary index", channels[RESTARTED], restart_records));
      env.check(stopped_live == 0, $sformatf(
                "stopped channel %0d: %0d live records after its STOP", channels[STOPPED], stopped_live));
      $display("top_sync_gen: %0d ms simulated", elapsed_ms);
      env.finish();
    end
end
