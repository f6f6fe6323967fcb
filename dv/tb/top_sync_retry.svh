// Failed sync retries, and stop, restart and loss of lock clearing the sync state

if (1) begin : top_sync_retry
  bit selected = kg_tb_test_pkg::picked("top_sync_retry");

  localparam int CHANNEL = 7;
  localparam int SIGNS = 4;
  localparam int LOCK_COUNT = 4;
  localparam int FAILURES_BEFORE_STOP = 3;

  int satellite;
  int secondary_shift;

  // Requests that the sign rules give from the records
  longint requests[$];
  int model_gen;
  int signs;
  bit previous_locked;
  longint locked_at;
  longint lost_at;

  // Failed results seen through the registers
  longint failures[$];
  int failure_gens[$];
  logic [31:0] counts_seen;
  logic [31:0] stale_before;
  logic [31:0] counts_before;

  // Collect signs as the specification describes, from every live record of the channel
  function automatic void scan();
    foreach (env.track_entries[e]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[e].entry);
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      if (int'(record.channel) != CHANNEL || record.flags[FLAG_DISCARDED]) continue;
      if (int'(record.gen) != model_gen) begin
        model_gen = int'(record.gen);
        signs = 0;
        previous_locked = 1'b0;
        locked_at = -1;
      end
      if (record.track_state == TRACK_LOCKED && locked_at < 0) begin
        locked_at = sample;
        $display("[%0d] channel %0d gen %0d locked on the dump at %0d", env.cycle, CHANNEL, model_gen, sample);
      end
      if (record.track_state == TRACK_LOST && lost_at < 0) begin
        lost_at = sample;
        $display("[%0d] channel %0d lost lock on the dump at %0d", env.cycle, CHANNEL, sample);
      end
      if (previous_locked && record.flags[FLAG_EPOCH] && record.flags[FLAG_PLL_LOCK]) begin
        signs++;
        if (signs == SIGNS) begin
          requests.push_back(sample);
          signs = 0;
        end
      end else begin
        signs = 0;
      end
      previous_locked = record.track_state == TRACK_LOCKED;
    end
  endfunction

  // Take every new failed result from the counters, with its channel, generation and scores
  task automatic poll();
    logic [31:0] counts;
    logic [31:0] last;
    logic [31:0] scores;
    logic [31:0] status;
    longint n;
    env.read("LOOP_SYNC_COUNTS", counts);
    if (counts == counts_seen) return;
    env.read("LOOP_SYNC_LAST", last);
    env.read("LOOP_SYNC_SCORES", scores);
    env.read("IRQ_STATUS", status);
    env.read_sample(n);
    $display("[%0d] sync result at sample %0d: counts %h last %h scores %h", env.cycle, n, counts, last, scores);
    env.check(counts[15:0] == counts_seen[15:0] && counts[31:16] == counts_seen[31:16] + 16'd1, $sformatf(
              "one failed result since the last poll, counts %h after %h", counts, counts_seen));
    env.check(
        int'(last[5:0]) == CHANNEL && !last[6] && int'(last[15:8]) == env.expected_gen[CHANNEL] &&
                int'(scores[7:0]) == SIGNS,
        $sformatf(
        "failed result of channel %0d gen %0d with best score %0d: LOOP_SYNC_LAST %h, scores %h",
        CHANNEL,
        env.expected_gen[CHANNEL],
        SIGNS,
        last,
        scores
        ));
    env.check(status[IRQ_SEC_SYNC] && env.irq, $sformatf("sync interrupt for a failed result, status %h", status));
    env.write("IRQ_STATUS", 1 << IRQ_SEC_SYNC);
    failures.push_back(n);
    failure_gens.push_back(int'(last[15:8]));
    counts_seen = counts;
  endtask

  task automatic run_ms(int count, ref int elapsed_ms);
    for (int ms = 0; ms < count; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      elapsed_ms++;
      poll();
      scan();
      env.drain(1'b0);
      if (elapsed_ms % 20 == 0) begin
        $display("[%0d] %0d ms: %0d failed results, %0d requests from the records, %0d checked, %0d failed",
                 env.cycle, elapsed_ms, failures.size(), requests.size(), env.track_checked, env.failed);
      end
    end
  endtask

  task automatic wait_failures(int count, int max_ms, ref int elapsed_ms);
    automatic int target = failures.size() + count;
    while (failures.size() < target && elapsed_ms < max_ms) run_ms(1, elapsed_ms);
    env.check(failures.size() >= target, $sformatf("%0d failed results within %0d ms", failures.size(), elapsed_ms));
  endtask

  // Start on the true code phase with the secondary index shifted by the same amount every time
  task automatic start();
    automatic longint n;
    automatic kg_truth_t truth;
    automatic kg_b1c_satellite sv = env.generator.satellites[satellite];
    env.read_sample(n);
    truth = env.generator.truth(satellite, 0, n + 2000 + env.antenna_offset[0]);
    // Keep the test's own loop gains through pull-in, as the loop specification asks of host starts
    env.write("LOOP_PULLIN", 0);
    env.start_channel(CHANNEL, 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                      (truth.secondary_index + secondary_shift) % SECONDARY_LEN,
                      int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)), sv.data_w, sv.data_p, sv.pilot_w,
                      sv.pilot_p, sv.secondary_w, sv.secondary_p, 32, 32, LOCK_COUNT);
  endtask

  task automatic commit(string operation);
    env.write("CMD_COMMIT", (CHANNEL << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command(operation) << env.shift(
              "CMD_COMMIT_OP")));
    env.wait_command_taken();
  endtask

  initial
    if (selected) begin
      automatic logic [31:0] value;
      automatic int max_ms = 600;
      automatic int elapsed_ms = 0;
      automatic int earlier;
      automatic int matched = 0;
      automatic longint window = SAMPLE_RATE_HZ / 1000 * 3 / 2;

      if ($value$plusargs("max_ms=%d", max_ms)) $display("top_sync_retry: run at most %0d ms", max_ms);
      env.setup("top_sync_retry", 2_000_000 + longint'(max_ms) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
      satellite = env.add_satellite(45.0);
      secondary_shift = env.random.range(1, SECONDARY_LEN - 1);
      model_gen = -1;
      lost_at = -1;
      env.quiet = 1'b1;
      env.power_up();
      env.wait_codegen_ready(300_000);
      env.read("LOOP_APPLY_DELAY", value);
      env.apply_delay = int'(value[15:0]);
      env.setup_rings(4096);
      env.calibrate(0);

      // Ask for a score above N, so every search fails
      env.write("LOOP_SYNC_CTRL", (1 << env.shift("LOOP_SYNC_CTRL_ENABLE")) | (SIGNS << env.shift(
                "LOOP_SYNC_CTRL_SIGNS")) | ((SIGNS + 1) << env.shift("LOOP_SYNC_CTRL_THRESHOLD")));
      env.write("IRQ_ENABLE", 1 << IRQ_SEC_SYNC);
      env.read("LOOP_SYNC_COUNTS", counts_before);
      env.read("LOOP_SYNC_STALE", stale_before);
      counts_seen = counts_before;
      start();

      // Retry after every failure
      wait_failures(FAILURES_BEFORE_STOP, max_ms, elapsed_ms);

      // Stop with two signs collected, then nothing may come
      run_ms(25, elapsed_ms);
      commit("STOP");
      env.drain(1'b0);
      env.expected_gen[CHANNEL] = (env.expected_gen[CHANNEL] + 1) % 256;
      earlier = failures.size();
      run_ms(60, elapsed_ms);
      env.check(failures.size() == earlier, $sformatf(
                "no result in 60 ms after the STOP, %0d seen", failures.size() - earlier));

      // Restart with the same secondary shift, so old signs would continue the vector
      start();
      wait_failures(1, max_ms, elapsed_ms);
      env.check(
          locked_at >= 0 && failures.size() > earlier && failures[earlier] - locked_at >= longint'(SIGNS) *
                SAMPLE_RATE_HZ / 100,
          $sformatf(
          "first result after the restart at %0d, %0d signs after the lock at %0d",
          failures[earlier],
          SIGNS,
          locked_at
          ));

      // Lose lock with signs collected, then nothing may come
      run_ms(15, elapsed_ms);
      env.write("CH_LOCK_CFG", (LOCK_COUNT << env.shift("CH_LOCK_CFG_LOCK_COUNT")) | (32'hFFFF << env.shift(
                "CH_LOCK_CFG_CN0_LOCK_MIN")), CHANNEL);
      commit("LOOP");
      while (lost_at < 0 && elapsed_ms < max_ms) run_ms(1, elapsed_ms);
      env.check(lost_at >= 0, $sformatf("loss of lock within %0d ms", elapsed_ms));
      earlier = failures.size();
      run_ms(60, elapsed_ms);
      env.check(failures.size() == earlier, $sformatf(
                "no result in 60 ms after the loss, %0d seen", failures.size() - earlier));

      // Every failure answers one request of the sign rules, and nothing was stale
      run_ms(5, elapsed_ms);
      foreach (failures[k]) begin
        if (k < requests.size() && failures[k] >= requests[k] && failures[k] - requests[k] <= window) matched++;
        else
          env.check(1'b0, $sformatf(
                    "failed result %0d seen at %0d, request from the records at %0d",
                    k,
                    failures[k],
                    (k < requests.size()) ? requests[k] : -1
                    ));
      end
      env.check(matched == requests.size() && matched == failures.size(), $sformatf(
                "%0d of %0d failed results match the %0d requests of the sign rules",
                matched,
                failures.size(),
                requests.size()
                ));
      env.read("LOOP_SYNC_STALE", value);
      env.check(value == stale_before, $sformatf("LOOP_SYNC_STALE %h, %h earlier", value, stale_before));
      env.read("LOOP_SYNC_COUNTS", value);
      env.check(value[15:0] == counts_before[15:0], $sformatf("no search found, LOOP_SYNC_COUNTS %h", value));
      $display("top_sync_retry: %0d ms simulated", elapsed_ms);
      env.finish();
    end
end
