// Every channel for 30 ms under search, capture and write backpressure

if (1) begin : top_sustained
  bit selected = kg_tb_test_pkg::picked("top_sustained");

  localparam int RUN_MS = 30;
  localparam int SATELLITES = 8;
  localparam int JOB_BLOCKS = 2;
  localparam int JOBS_AHEAD = 2;
  localparam int RAW_ANTENNA = 0;
  localparam int RAW_SAMPLES = REAL_IF_INPUT ? 192 : 48;
  localparam int RAW_BITS = REAL_IF_INPUT ? 2 : 8;
  localparam int UPDATE_LIMIT = 2000;

  search_job_t jobs[$];
  int jobs_pushed;
  int results_seen;
  entry_t first_records[$];
  int first_taps_checked;
  longint raw_next = -1;
  int raw_blocks;
  int raw_unchecked;
  int raw_mismatches;

  // Keep the job queue from running dry, one satellite after another on the same snapshot
  task automatic feed_jobs();
    logic [31:0] value;
    int level;
    env.read("MGR_JOBS", value);
    level = int'((value >> env.shift("MGR_JOBS_LEVEL")) & 32'hF);
    while (level < JOBS_AHEAD) begin
      automatic search_job_t job = job_for_satellite(jobs_pushed % SATELLITES, jobs_pushed % 256);
      job.new_snapshot = (jobs_pushed == 0);
      job.coarse_bins = 11;
      job.centre_doppler = env.random.range(-16, 16);
      job.first_block = env.random.range(0, SEARCH_BLOCKS - JOB_BLOCKS);
      job.last_block = job.first_block + JOB_BLOCKS - 1;
      push_job(job);
      jobs.push_back(job);
      jobs_pushed++;
      level++;
    end
  endtask

  // Take every waiting result in push order
  task automatic take_results();
    logic [31:0] value;
    search_event_t result;
    search_job_t job;
    forever begin
      env.read("MGR_EVENTS", value);
      if (!value[env.shift("MGR_EVENTS_VALID")]) break;
      next_event(result, 1000);
      if (jobs.size() == 0) begin
        env.check(1'b0, $sformatf("result with tag %0d and no job waiting", result.tag));
        continue;
      end
      job = jobs.pop_front();
      env.check(result.kind == EVENT_RESULT && result.tag == job.tag && result.pass == ratio_pass(result, job.t1, job.t2
                ), $sformatf("result of job %0d: kind %0d tag %0d pass %0d", job.tag, result.kind, result.tag,
                             result.pass));
      results_seen++;
    end
  endtask

  // Hold the first record of a channel whose start sample is not known yet
  function automatic void hold_first_records();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      automatic int channel = int'(record.channel);
      if (channel >= NUM_CHANNELS || record.flags[FLAG_DISCARDED]) continue;
      if (!env.models[channel].start_known && env.interval_start[channel] < 0) begin
        first_records.push_back(env.track_entries[i].entry);
      end
    end
  endfunction

  // Check the held records' taps once their start sample is solved
  function automatic void check_first_records();
    for (int i = first_records.size() - 1; i >= 0; i--) begin
      automatic track_record_t record = track_record_t'(first_records[i]);
      automatic int channel = int'(record.channel);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      automatic kg_channel_model model = env.models[channel];
      automatic longint taps[NUM_TAPS][2];
      automatic int prompt = FULL_QMBOC ? TAP_QMBOC_P : TAP_PILOT_P;
      if (!model.start_known) continue;
      first_records.delete(i);
      if (!env.expected_taps(channel, model.start_sample, sample - 1, taps)) begin
        env.check(1'b0, $sformatf("channel %0d first interval [%0d, %0d] outside the samples kept", channel,
                                  model.start_sample, sample - 1));
        continue;
      end
      env.check(record.pilot_i == 32'(taps[prompt][0]) && record.pilot_q == 32'(taps[prompt][1]) &&
                    record.data_i == 32'(taps[TAP_DATA_P][0]) && record.data_q == 32'(taps[TAP_DATA_P][1]),
                $sformatf("channel %0d first taps of [%0d, %0d]: pilot %0d %0d data %0d %0d (expected %0d %0d %0d %0d)",
                          channel, model.start_sample, sample - 1, record.pilot_i, record.pilot_q, record.data_i,
                          record.data_q, taps[prompt][0], taps[prompt][1], taps[TAP_DATA_P][0], taps[TAP_DATA_P][1]));
      first_taps_checked++;
    end
  endfunction

  // Compare every captured sample with what the source sent, block after block
  function automatic void check_raw(bit stopped);
    while (env.raw_entries.size() > 0) begin
      automatic raw_block_t block = raw_block_t'(env.raw_entries[0].entry);
      automatic longint first = longint'({block.sample_hi, block.sample_lo});
      automatic int count = RAW_SAMPLES;
      env.raw_entries.delete(0);
      if (stopped && block.valid_bytes < 48) begin
        count = block.valid_bytes == 0 ? 0 : (int'(block.valid_bytes) - 1) * 8 / RAW_BITS + 1;
      end
      if (int'(block.antenna) != RAW_ANTENNA || block.source != 0 || (!stopped && block.valid_bytes != 48) ||
          (raw_next >= 0 && first != raw_next)) begin
        env.check(1'b0, $sformatf("raw block %0d: antenna %0d source %0d bytes %0d first sample %0d, expected %0d",
                                  raw_blocks, block.antenna, block.source, block.valid_bytes, first, raw_next));
      end
      raw_next = first + RAW_SAMPLES;
      for (int k = 0; k < count; k++) begin
        automatic longint sent_index = first + k + env.antenna_offset[RAW_ANTENNA];
        if (RAW_ANTENNA == 0 ? !env.u_source0.in_history(sent_index) : !env.u_source1.in_history(sent_index)) begin
          raw_unchecked++;
        end else if (8'(block.payload[k*RAW_BITS+:RAW_BITS]) != env.sent(RAW_ANTENNA, sent_index)) begin
          raw_mismatches++;
        end
      end
      raw_blocks++;
    end
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic longint run_start;
    automatic longint window_start;
    automatic longint window;
    automatic longint accum_cycles;
    automatic longint active_cycles;
    automatic int satellites[SATELLITES];
    automatic int active_seen = 0;
    automatic int busy_seen = 0;
    automatic int raw_expected;
    automatic logic [31:0] underruns[2];
    automatic logic [31:0] realigns[2];

    env.setup("top_sustained", 64'd32_000_000);
    foreach (satellites[s]) satellites[s] = env.add_satellite(real'(env.random.range(40, 50)));

    // Line the code phases up within a tenth of a chip, so every channel dumps within a few samples of the others
    // and each epoch queues all of them at the loop engine, the worst case for the update latency
    foreach (satellites[s]) begin
      env.generator.satellites[satellites[s]].code_phase0 = env.generator.satellites[satellites[0]].code_phase0 +
          0.1 * env.random.uniform();
    end
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    if (NUM_ANTENNAS > 1) env.calibrate(1);

    // Half the W beats stalled, random AW stalls and late responses
    env.u_memory.w_ready_probability  = 0.5;
    env.u_memory.aw_ready_probability = 0.7;
    env.u_memory.response_delay_max   = 24;

    // Fill a snapshot, then queue searches of the generated satellites
    env.write("ACQ_CTRL", 1);
    $display("[%0d] capturing %0d samples for the first snapshot", env.cycle, SNAPSHOT_SAMPLES);
    $fflush();
    env.samples(SNAPSHOT_SAMPLES + 2000);
    feed_jobs();
    env.read("ACQ_STATUS", value);
    for (int waited = 0; waited < 200 && !value[env.shift("ACQ_STATUS_BUSY")]; waited++) begin
      env.core_cycles(500);
      env.read("ACQ_STATUS", value);
    end
    env.check(value[env.shift("ACQ_STATUS_BUSY")], $sformatf("search array busy before the channels start, %h", value));

    // Start every channel
    env.read_sample(n);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      env.start_on_satellite(c, satellites[c%SATELLITES], (c / SATELLITES) % NUM_ANTENNAS, n + 2000 + 40 * c);
    end
    env.read_sample(n);
    env.enable_measurements(n + 100, SAMPLE_RATE_HZ / 10000);
    env.raw_entries.delete();
    env.arm_capture(RAW_ANTENNA, 1'b0, n + 200, 0, 1'b1);
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      env.read("FE_UNDERRUN", underruns[antenna], antenna);
      env.read("FE_REALIGN", realigns[antenna], antenna);
    end
    env.write("ACQ_CLEAR", 1);
    window_start = env.cycle;
    run_start = env.cycle;

    for (int ms = 1; ms <= RUN_MS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      hold_first_records();
      env.drain(1'b1);
      check_first_records();
      check_raw(1'b0);
      take_results();
      feed_jobs();
      env.read("ACQ_STATUS", value);
      if (value[env.shift("ACQ_STATUS_JOB_ACTIVE")]) active_seen++;
      if (value[env.shift("ACQ_STATUS_BUSY")]) busy_seen++;
      $display("[%0d] %0d ms: %0d tracking and %0d measurement records, %0d taps, %0d raw blocks, %0d results, worst update %0d cycles, %0d failed",
               env.cycle, ms, env.track_checked, env.meas_checked, env.taps_checked + first_taps_checked, raw_blocks,
               results_seen, kg_update_watch_pkg::worst_latency, env.failed);

      // Flush each line, because Verilator buffers its output until the end of a run
      $fflush();
    end
    env.read("ACQ_ACCUM_CYCLES", value);
    accum_cycles = longint'(value);
    window = env.cycle - window_start;
    env.read("ACQ_ACTIVE_CYCLES", value);
    active_cycles = longint'(value);
    $display("[%0d] %0d cycles for %0d ms of %0d channels", env.cycle, env.cycle - run_start, RUN_MS, NUM_CHANNELS);

    // Search array busy through the window
    $display("[%0d] search: %0d accumulating and %0d active cycles of %0d, %.1f %% busy, %0d jobs pushed", env.cycle,
             accum_cycles, active_cycles, window, 100.0 * real'(accum_cycles) / real'(active_cycles), jobs_pushed);
    env.read("ACQ_STATUS", value);
    env.check(value[env.shift("ACQ_STATUS_JOB_ACTIVE")] && active_seen == RUN_MS, $sformatf(
              "job active at %0d and array busy at %0d of %0d millisecond reads", active_seen, busy_seen, RUN_MS));
    env.check(real'(active_cycles) >= 0.99 * real'(window), $sformatf(
              "job active for %0d of %0d cycles", active_cycles, window));
    env.check(real'(accum_cycles) >= 0.90 * real'(active_cycles), $sformatf(
              "array accumulated in %0d of %0d active cycles", accum_cycles, active_cycles));
    env.check(results_seen >= 1, $sformatf("%0d results taken", results_seen));

    // Raw capture kept up with every sample
    env.write("RAW_CTRL", 0);
    env.core_cycles(4000);
    check_raw(1'b1);
    raw_expected = RUN_MS * (SAMPLE_RATE_HZ / 1000) / RAW_SAMPLES;
    env.check(raw_blocks >= raw_expected && raw_mismatches == 0 && raw_unchecked == 0, $sformatf(
              "%0d raw blocks (at least %0d), %0d samples differ, %0d not kept by the source", raw_blocks,
              raw_expected, raw_mismatches, raw_unchecked));

    // Nothing dropped, late or lost
    env.read_sample(n);
    env.core_cycles(4000);
    hold_first_records();
    env.drain(1'b1);
    check_first_records();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      automatic longint pending = env.models[c].next_dump(env.interval_start[c]);
      env.check(env.track_count[c] > 0 && pending > n - 2 * env.apply_delay, $sformatf(
                "channel %0d gave %0d tracking records, next dump at %0d, now %0d", c, env.track_count[c], pending, n));
    end
    env.check(first_records.size() == 0 && env.taps_unchecked == first_taps_checked, $sformatf(
              "taps of %0d records checked, %0d of them first intervals, %0d left unchecked",
              env.taps_checked + first_taps_checked, first_taps_checked, env.taps_unchecked - first_taps_checked));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      env.read("RING_STATUS", value, ring);
      env.check(value == 0, $sformatf("ring %0d status %h under backpressure", ring, value));
    end
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      env.read("FE_OVERFLOW", value, antenna);
      env.check(value == 0, $sformatf("antenna %0d overflow count %0d", antenna, value));
      env.read("FE_UNDERRUN", value, antenna);
      env.check(value == underruns[antenna], $sformatf(
                "antenna %0d underrun count %0d, %0d before the window", antenna, value, underruns[antenna]));
      env.read("FE_REALIGN", value, antenna);
      env.check(value == realigns[antenna], $sformatf(
                "antenna %0d realignment count %0d, %0d before the window", antenna, value, realigns[antenna]));
    end
    env.read("MEAS_MISSED", value);
    env.check(value == 0, $sformatf("missed epochs %0d", value));

    // Every update within its limit of its dump, as the testbench saw them
    $display("[%0d] updates: %0d of %0d dumps, mean %.1f and worst %0d cycles (channel %0d, dump sample %0d), worst %0d from acceptance",
             env.cycle, kg_update_watch_pkg::updates, kg_update_watch_pkg::dumps,
             real'(kg_update_watch_pkg::total_latency) / real'(kg_update_watch_pkg::updates),
             kg_update_watch_pkg::worst_latency, kg_update_watch_pkg::worst_channel,
             kg_update_watch_pkg::worst_sample, kg_update_watch_pkg::worst_from_accept);
    env.check(kg_update_watch_pkg::updates > 0 && kg_update_watch_pkg::over_limit == 0 &&
                  kg_update_watch_pkg::worst_latency <= UPDATE_LIMIT, $sformatf(
              "%0d updates, %0d over %0d cycles from their dump, worst %0d", kg_update_watch_pkg::updates,
              kg_update_watch_pkg::over_limit, UPDATE_LIMIT, kg_update_watch_pkg::worst_latency));
    env.check(kg_update_watch_pkg::without_update == 0 && kg_update_watch_pkg::unmatched_updates == 0 &&
                  kg_update_watch_pkg::unplaced == 0, $sformatf(
              "%0d dumps without an update, %0d updates without a dump, %0d dumps without a slot",
              kg_update_watch_pkg::without_update, kg_update_watch_pkg::unmatched_updates,
              kg_update_watch_pkg::unplaced));
    env.check(kg_update_watch_pkg::pending == 0 ||
                  kg_update_watch_pkg::cycle - kg_update_watch_pkg::oldest_pending_cycle <= UPDATE_LIMIT, $sformatf(
              "%0d dumps waiting, the oldest for %0d cycles", kg_update_watch_pkg::pending,
              kg_update_watch_pkg::cycle - kg_update_watch_pkg::oldest_pending_cycle));
    env.read("LOOP_LATENCY", value);
    env.check(int'(value[15:0]) == kg_update_watch_pkg::worst_from_accept && value <= 384, $sformatf(
              "worst loop latency register %0d cycles, %0d from acceptance as seen", value,
              kg_update_watch_pkg::worst_from_accept));
    env.finish();
  end
end
