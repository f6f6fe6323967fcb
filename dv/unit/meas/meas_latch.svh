// Measurement latch scheduling and record contents

if (1) begin : meas_latch
  bit selected = kg_tb_test_pkg::picked("meas_latch");

  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int READ_LATENCY = 2;
  localparam int DONE_CYCLE = 14;
  localparam int FIRST_LEAD = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle;
  int errors;
  int checks;

  initial if (selected) forever #5 clk = ~clk;
  always @(posedge clk) cycle++;

  kg_slot_if slot_bus ();
  kg_capture_if capture ();
  kg_stream_if #(.T(entry_t)) records ();
  meas_cfg_t cfg;
  meas_status_t status;
  logic epoch_event;

  kg_meas_latch dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot_bus),
      .capture    (capture),
      .records    (records),
      .cfg        (cfg),
      .status     (status),
      .epoch_event(epoch_event)
  );

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s", cycle, what);
    end
  endfunction

  function automatic int unsigned seed_of(string name);
    int unsigned hash = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ int'(name[i])) * 32'h0100_0193;
    return hash;
  endfunction

  // Stop a hung run
  initial if (selected) begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "meas_latch: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // Slot timer
  sample_n_t now_sample;
  int slot_phase;
  bit ready_random;

  always @(posedge clk) begin
    logic start;
    start = 1'b0;
    if (rst_n) begin
      if (slot_phase == 0) begin
        now_sample = now_sample + 1'b1;
        start = 1'b1;
        slot_bus.sample_n <= now_sample;
        slot_bus.notch_flag <= NUM_ANTENNAS'($urandom());
      end
      slot_phase = (slot_phase + 1) % CYCLES_PER_SAMPLE;
    end
    slot_bus.slot_start <= start;
    records.ready <= ready_random ? 1'($urandom_range(1, 0)) : 1'b1;
  end

  // Lane capture model
  capture_t captured[NUM_CHANNELS];
  entry_t expected[$];
  sample_n_t armed_epochs[$];
  longint arm_since;
  sample_n_t seen_sample;
  sample_n_t seen_last;
  sample_n_t seen_before_last;
  logic arm_before;
  int done_countdown;
  sample_n_t model_epoch;
  logic [READ_LATENCY-1:0] rvalid_pipe;
  capture_t rdata_pipe[READ_LATENCY];
  int captures;
  int answers;
  int free_countdown;
  sample_n_t free_samples[$];
  logic [NUM_ANTENNAS-1:0] epoch_flags;
  int notch_records[2];

  function automatic capture_t random_capture();
    capture_t c;
    c.active = ($urandom_range(9, 0) < 7);
    c.gen = gen_t'($urandom());
    c.antenna = ANTENNA_W'($urandom());
    c.nco.carr_phase = $urandom();
    c.nco.carr_cycles = $urandom();
    c.nco.carr_rate = $urandom();
    c.nco.code_frac = $urandom();
    c.nco.chip_idx = CHIP_IDX_W'($urandom_range(PRIMARY_LEN - 1, 0));
    c.nco.ms_idx = MS_IDX_W'($urandom_range(MS_PER_CODE - 1, 0));
    c.nco.sec_idx = SEC_IDX_W'($urandom_range(SECONDARY_LEN - 1, 0));
    c.nco.code_rate = $urandom();
    c.nco.subc_ofs = $urandom();
    c.status.cn0 = CN0_W'($urandom());
    c.status.state = track_state_e'($urandom_range(3, 0));
    c.status.pll_lock = 1'($urandom());
    c.status.fll_lock = 1'($urandom());
    c.status.code_lock = 1'($urandom());
    c.status.sec_sync = 1'($urandom());
    c.status.polarity = 1'($urandom());
    return c;
  endfunction

  // Place the fields by the word table, not through the package struct
  function automatic entry_t expected_record(int channel, sample_n_t epoch, capture_t c,
                                             logic [NUM_ANTENNAS-1:0] flags);
    logic [ENTRY_WORDS-1:0][31:0] w;
    w = '0;
    w[0][7:0] = 8'h01;
    w[0][15:8] = 8'(channel);
    w[0][23:16] = c.gen;
    w[0][24] = c.status.polarity;
    w[0][25] = c.status.pll_lock;
    w[0][26] = c.status.fll_lock;
    w[0][27] = c.status.code_lock;
    w[0][28] = c.status.sec_sync;
    w[2] = epoch[31:0];
    w[3][15:0] = epoch[47:32];
    w[3][19:16] = c.nco.ms_idx;
    w[3][23:20] = 4'(c.status.state);
    w[3][24] = c.antenna;
    w[3][25] = (int'(c.antenna) < NUM_ANTENNAS) ? flags[c.antenna] : 1'b0;
    w[4][13:0] = c.nco.chip_idx;
    w[4][26:16] = c.nco.sec_idx;
    w[5] = c.nco.code_frac;
    w[6] = c.nco.carr_phase;
    w[7] = c.nco.carr_cycles;
    w[8] = c.nco.carr_rate;
    w[9] = c.nco.code_rate;
    w[10] = c.nco.subc_ofs;
    w[11][15:0] = c.status.cn0;
    return entry_t'(w);
  endfunction

  always @(posedge clk) begin
    logic done_next;
    logic rvalid_next;
    capture_t rdata_next;
    done_next   = 1'b0;
    rvalid_next = rvalid_pipe[READ_LATENCY-2];
    rdata_next  = rdata_pipe[READ_LATENCY-2];
    if (!rst_n) begin
      arm_since = -1;
      done_countdown = -1;
      seen_sample = '0;
      seen_last = '0;
      seen_before_last = '0;
      rvalid_pipe = '0;
      rdata_pipe[0] = '0;
      answers = 0;
      free_countdown = -1;
    end else begin
      // Mirror the latch's sample, one and two edges back
      seen_before_last = seen_last;
      seen_last = seen_sample;
      if (slot_bus.slot_start) seen_sample = slot_bus.sample_n;

      // Watch the arm
      if (capture.arm && !arm_before && arm_since < 0) begin
        check(capture.epoch_sample >= seen_before_last + 3,
              $sformatf("epoch %0d armed at sample %0d", capture.epoch_sample, seen_before_last));
        arm_since = cycle;
        armed_epochs.push_back(capture.epoch_sample);
        model_epoch = capture.epoch_sample;
      end
      if (arm_since >= 0 && done_countdown != 0)
        check(capture.arm && capture.epoch_sample == model_epoch, "arm or epoch dropped early");

      // Copy every channel in the epoch slot
      if (slot_bus.slot_start && arm_since >= 0 && slot_bus.sample_n == model_epoch && done_countdown < 0) begin
        check(arm_since <= cycle - CYCLES_PER_SAMPLE, $sformatf(
              "epoch %0d armed only %0d cycles ahead", model_epoch, cycle - arm_since));
        epoch_flags = slot_bus.notch_flag;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          captured[ch] = random_capture();
          if (captured[ch].active) expected.push_back(expected_record(ch, model_epoch, captured[ch], epoch_flags));
        end
        done_countdown = DONE_CYCLE;
        captures++;
      end
      if (slot_bus.slot_start && arm_since >= 0 && done_countdown < 0)
        check(slot_bus.sample_n <= model_epoch, "arm held past its epoch");

      if (done_countdown > 0) begin
        done_countdown--;
        if (done_countdown == 0) begin
          done_next = 1'b1;
          done_countdown = -1;
          arm_since = -1;
        end
      end

      // Note the sample two cycles after the last answer, when the latch is free to arm again
      if (free_countdown > 0) begin
        free_countdown--;
        if (free_countdown == 0) begin
          free_samples.push_back(seen_sample);
          free_countdown = -1;
        end
      end
      if (capture.rvalid) begin
        answers++;
        if (answers == NUM_CHANNELS) begin
          answers = 0;
          free_countdown = 2;
        end
      end

      // Answer reads two cycles later
      check(!capture.req || (arm_since < 0 && done_countdown < 0), "read while armed");
      rvalid_pipe = {rvalid_pipe[READ_LATENCY-2:0], capture.req};
      for (int k = READ_LATENCY - 1; k > 0; k--) rdata_pipe[k] = rdata_pipe[k-1];
      rdata_pipe[0] = captured[int'(capture.lane)*CHANNELS_PER_LANE+int'(capture.slot)];
    end
    arm_before = rst_n && capture.arm;
    capture.done   <= done_next;
    capture.rvalid <= rst_n && rvalid_next;
    capture.state  <= rdata_next;
  end

  // Compare each record
  int records_seen;
  int events_seen;
  always @(posedge clk) begin
    if (rst_n && records.valid && records.ready) begin
      meas_record_t got;
      meas_record_t want;
      got = meas_record_t'(records.data);
      records_seen++;
      if (expected.size() == 0) begin
        check(0, "record without a capture");
      end else begin
        want = meas_record_t'(expected.pop_front());
        check(records.data == entry_t'(want), $sformatf(
              "record %0d\n got  %h\n want %h", records_seen, records.data, entry_t'(want)));
        check(got.entry_type == ENTRY_TYPE_MEAS && got.seq_num == 0, "type or seq_num");
        notch_records[got.notch]++;
      end
    end
    if (rst_n && epoch_event) events_seen++;
  end

  // Expected grid from the enable sample
  function automatic sample_n_t first_epoch(sample_n_t enable_sample, sample_n_t start, int period);
    longint reference;
    longint steps;
    reference = longint'(enable_sample) + FIRST_LEAD;
    if (longint'(start) >= reference) return start;
    steps = (reference - longint'(start) + period - 1) / period;
    return sample_n_t'(longint'(start) + steps * period);
  endfunction

  // Enable in the middle of a slot so the enable sample is unambiguous
  bit relative_start;

  task automatic enable_at(sample_n_t start, int period, output sample_n_t enable_sample, output sample_n_t used);
    while (slot_phase != 3) @(posedge clk);
    used = relative_start ? now_sample + start : start;
    cfg.start_sample <= used;
    cfg.period <= period;
    cfg.enable <= 1'b1;
    @(posedge clk);
    enable_sample = now_sample;
  endtask

  task automatic disable_and_settle();
    cfg.enable <= 1'b0;
    wait (arm_since < 0 && done_countdown < 0);
    repeat (NUM_CHANNELS * 2 + 20) @(posedge clk);
  endtask

  // Check that epochs follow the grid and count the skipped points
  task automatic run_grid(string name, sample_n_t start, int period, int epochs, bit expect_misses);
    sample_n_t enable_sample;
    sample_n_t first;
    sample_n_t used_start;
    int base_missed;
    int base_events;
    int base_count;
    longint skipped;
    armed_epochs.delete();
    free_samples.delete();
    base_missed = int'(status.missed_count);
    base_events = events_seen;
    base_count  = int'(status.epoch_count);
    enable_at(start, period, enable_sample, used_start);
    first = first_epoch(enable_sample, used_start, period);
    $display("meas_latch: %s, start %0d, period %0d, enabled at %0d, first epoch %0d", name, used_start, period,
             enable_sample, first);
    wait (armed_epochs.size() >= epochs);
    disable_and_settle();
    check(armed_epochs[0] == first, $sformatf("%s: first epoch %0d, want %0d", name, armed_epochs[0], first));
    skipped = 0;
    for (int k = 1; k < armed_epochs.size(); k++) begin
      longint step;
      step = longint'(armed_epochs[k]) - longint'(armed_epochs[k-1]);
      check(step > 0 && step % period == 0, $sformatf("%s: epoch %0d off the grid", name, armed_epochs[k]));
      skipped += step / period - 1;

      // A skipped epoch was less than three samples ahead once the latch was free
      for (longint epoch = longint'(armed_epochs[k-1]) + period; epoch < longint'(armed_epochs[k]); epoch += period) begin
        check(k - 1 < free_samples.size() && epoch < longint'(free_samples[k-1]) + 3, $sformatf(
              "%s: epoch %0d skipped, latch free at sample %0d", name, epoch,
              (k - 1 < free_samples.size()) ? free_samples[k-1] : '0));
      end
    end
    if (!expect_misses) check(skipped == 0, $sformatf("%s: %0d epochs skipped", name, skipped));
    else check(skipped > 0, $sformatf("%s: no epoch skipped", name));
    check(
        longint'(status.missed_count) - base_missed >= skipped &&
          longint'(status.missed_count) - base_missed <= skipped + 2,
        $sformatf("%s: missed_count %0d, skipped %0d", name, int'(status.missed_count) - base_missed, skipped));
    check(events_seen - base_events == armed_epochs.size(), $sformatf(
          "%s: %0d epoch events for %0d epochs", name, events_seen - base_events, armed_epochs.size()));
    check(int'(status.epoch_count) - base_count == armed_epochs.size(), "epoch_count");
    check(status.last_epoch == armed_epochs[$], "last_epoch");
    check(expected.size() == 0, $sformatf("%s: %0d records missing", name, expected.size()));
  endtask

  string seed_name;
  int unsigned seed;

  initial if (selected) begin
    sample_n_t enable_sample;
    sample_n_t used_start;
    int quiet_arms;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_of(seed_name);
    void'($urandom(seed));
    $display("meas_latch: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    cycle = 0;
    errors = 0;
    checks = 0;
    captures = 0;
    records_seen = 0;
    events_seen = 0;
    notch_records = '{0, 0};
    slot_phase = 0;
    relative_start = 1'b0;
    ready_random = 1'b0;
    now_sample = 48'h0000_FFFF_FF00 + 48'($urandom_range(255, 0));
    cfg = '0;
    slot_bus.slot_start = 1'b0;
    slot_bus.sample_n = '0;
    slot_bus.sample = '0;
    slot_bus.notch_flag = '0;
    slot_bus.cycle = '0;
    capture.done = 1'b0;
    capture.rvalid = 1'b0;
    capture.state = '0;
    records.ready = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) captured[ch] = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // Start ahead of time
    run_grid("future start", now_sample + 200, 300, 5, 0);

    // Start in the past keeps the grid
    run_grid("past start", now_sample - 12345, 777, 4, 0);

    // Start too close to the enable is treated as past
    run_grid("near start", now_sample + 5, 40, 4, 0);

    // Grid points right at the lead limit
    relative_start = 1'b1;
    run_grid("start at the lead", FIRST_LEAD, 40, 2, 0);
    run_grid("start one short of the lead", FIRST_LEAD - 1, 40, 2, 0);
    run_grid("past grid point at the lead", FIRST_LEAD - 3 * 40, 40, 2, 0);
    relative_start = 1'b0;

    // Epochs closer than one readout are skipped and counted
    ready_random   = 1'b1;
    run_grid("short period", now_sample + 100, 2, 12, 1);
    run_grid("period of three", now_sample + 100, 3, 12, 1);

    // Backpressure alone with a safe period
    run_grid("slow consumer", now_sample + 100, 64, 6, 0);
    ready_random = 1'b0;

    // A zero period arms nothing
    $display("meas_latch: zero period");
    armed_epochs.delete();
    enable_at(now_sample + 50, 0, enable_sample, used_start);
    repeat (2000) @(posedge clk);
    quiet_arms = armed_epochs.size();
    check(quiet_arms == 0, "zero period armed an epoch");
    disable_and_settle();

    // Reset while armed, then run again
    $display("meas_latch: reset while armed");
    enable_at(now_sample + 40, 100, enable_sample, used_start);
    wait (capture.arm);
    @(posedge clk);
    rst_n <= 1'b0;
    cfg.enable <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    expected.delete();
    @(posedge clk);
    check(!capture.arm && !records.valid && status.epoch_count == 0 && status.missed_count == 0, "state after reset");
    run_grid("after reset", now_sample + 100, 200, 3, 0);

    repeat (50) @(posedge clk);
    $display("meas_latch: %0d captures, %0d records", captures, records_seen);

    // The notch bit took both values, so the records above checked it
    $display("meas_latch: %0d records with the notch bit set, %0d clear", notch_records[1], notch_records[0]);
    check(notch_records[0] > 0 && notch_records[1] > 0, "notch bit never changed in the records");
    $display("meas_latch: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end
end
