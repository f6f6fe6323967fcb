// Measurement schedule cleared and set up again

if (1) begin : meas_realign
  bit selected = kg_tb_test_pkg::picked("meas_realign");

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int READ_LATENCY = 2;
  localparam int DONE_CYCLE = 14;
  localparam int FIRST_LEAD = 16;
  localparam int ARM_LEAD = 3;
  localparam int ARM_WINDOW = 16;
  localparam int CLEAR_CYCLES = 400;
  localparam int SETTLE_SAMPLES = 50;
  localparam int NEW_PERIOD = 150;
  localparam int NEW_EPOCHS = 6;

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
    $fatal(1, "meas_realign: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // Slot timer
  sample_n_t now_sample;
  int slot_phase;

  always @(posedge clk) begin
    logic start;
    start = 1'b0;
    if (rst_n) begin
      if (slot_phase == 0) begin
        now_sample = now_sample + 1'b1;
        start = 1'b1;
        slot_bus.sample_n <= now_sample;
      end
      slot_phase = (slot_phase + 1) % CYCLES_PER_SAMPLE;
    end
    slot_bus.slot_start <= start;
  end

  // Lane capture model
  capture_t captured[NUM_CHANNELS];
  sample_n_t armed_epochs[$];
  sample_n_t seen_sample;
  sample_n_t seen_last;
  sample_n_t seen_before_last;
  sample_n_t model_epoch;
  sample_n_t idle_sample;
  logic arm_before;
  logic arm_seen;
  sample_n_t arm_epoch;
  bit armed;
  bit reading;
  int done_countdown;
  int idle_countdown;
  int answers;
  int records_due;
  logic [READ_LATENCY-1:0] rvalid_pipe;
  capture_t rdata_pipe[READ_LATENCY];

  always @(posedge clk) begin
    logic done_next;
    logic rvalid_next;
    capture_t rdata_next;
    done_next   = 1'b0;
    rvalid_next = rvalid_pipe[READ_LATENCY-2];
    rdata_next  = rdata_pipe[READ_LATENCY-2];
    if (!rst_n) begin
      armed = 1'b0;
      reading = 1'b0;
      done_countdown = -1;
      idle_countdown = -1;
      answers = 0;
      seen_sample = '0;
      seen_last = '0;
      seen_before_last = '0;
      rvalid_pipe = '0;
      rdata_pipe[0] = '0;
    end else begin
      // Mirror the latch's sample, one and two edges back
      seen_before_last = seen_last;
      seen_last = seen_sample;
      if (slot_bus.slot_start) seen_sample = slot_bus.sample_n;

      // Check each arm against the lead and the window
      if (capture.arm && !arm_before) begin
        check(!armed && !reading, $sformatf("epoch %0d armed while the latch was busy", capture.epoch_sample));
        check(capture.epoch_sample >= seen_before_last + ARM_LEAD && capture.epoch_sample <= seen_before_last + ARM_WINDOW,
              $sformatf("epoch %0d armed at sample %0d", capture.epoch_sample, seen_before_last));
        armed = 1'b1;
        model_epoch = capture.epoch_sample;
        armed_epochs.push_back(capture.epoch_sample);
      end
      if (armed && done_countdown != 0) check(capture.arm && capture.epoch_sample == model_epoch, "arm dropped early");

      // Copy every channel in the epoch slot
      if (slot_bus.slot_start && armed && done_countdown < 0) begin
        check(slot_bus.sample_n <= model_epoch, $sformatf("arm of epoch %0d held past it", model_epoch));
        if (slot_bus.sample_n == model_epoch) begin
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            captured[ch].active = ($urandom_range(3, 0) != 0);
            captured[ch].gen = gen_t'($urandom());
            if (captured[ch].active) records_due++;
          end
          done_countdown = DONE_CYCLE;
        end
      end
      if (done_countdown > 0) begin
        done_countdown--;
        if (done_countdown == 0) begin
          done_next = 1'b1;
          done_countdown = -1;
          armed = 1'b0;
          reading = 1'b1;
        end
      end

      // Note the sample at which the latch is idle again, two cycles after the last answer
      if (idle_countdown > 0) begin
        idle_countdown--;
        if (idle_countdown == 0) begin
          idle_sample = seen_last;
          reading = 1'b0;
          idle_countdown = -1;
        end
      end
      if (capture.rvalid) begin
        answers++;
        if (answers == NUM_CHANNELS) begin
          answers = 0;
          idle_countdown = 2;
        end
      end

      // Answer reads two cycles later
      check(!capture.req || reading, "read outside a readout");
      rvalid_pipe = {rvalid_pipe[READ_LATENCY-2:0], capture.req};
      for (int k = READ_LATENCY - 1; k > 0; k--) rdata_pipe[k] = rdata_pipe[k-1];
      rdata_pipe[0] = captured[int'(capture.lane)*CHANNELS_PER_LANE+int'(capture.slot)];
    end
    arm_before = rst_n && capture.arm;
    capture.done   <= done_next;
    capture.rvalid <= rst_n && rvalid_next;
    capture.state  <= rdata_next;
  end

  assign arm_seen  = capture.arm;
  assign arm_epoch = capture.epoch_sample;

  // Count records and events
  int records_seen;
  int events_seen;
  always @(posedge clk) begin
    if (rst_n && records.valid && records.ready) records_seen++;
    if (rst_n && epoch_event) events_seen++;
  end

  // First grid point at or after the enable sample plus the lead
  function automatic sample_n_t first_epoch(sample_n_t enable_sample, sample_n_t start, int period);
    longint reference;
    longint steps;
    reference = longint'(enable_sample) + FIRST_LEAD;
    if (longint'(start) >= reference) return start;
    steps = (reference - longint'(start) + period - 1) / period;
    return sample_n_t'(longint'(start) + steps * period);
  endfunction

  // Set the schedule in the middle of a slot so the enable sample is unambiguous
  task automatic enable_at(longint offset, int period, bit absolute, output sample_n_t enable_sample,
                           output sample_n_t start);
    while (slot_phase != 3) @(posedge clk);
    start = absolute ? sample_n_t'(offset) : sample_n_t'(longint'(now_sample) + offset);
    cfg.start_sample <= start;
    cfg.period <= period;
    cfg.enable <= 1'b1;
    @(posedge clk);
    enable_sample = now_sample;
  endtask

  // Restart from reset, which is the only way out of a latch that stays busy
  task automatic restart();
    @(posedge clk);
    rst_n <= 1'b0;
    cfg.enable <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Clear the enable and wait until the latch is idle, resetting it if it stays busy
  task automatic disable_and_settle(string name);
    sample_n_t deadline;
    cfg.enable <= 1'b0;
    deadline = now_sample + sample_n_t'(SETTLE_SAMPLES);
    while ((armed || reading || arm_seen) && now_sample < deadline) @(posedge clk);
    check(!armed && !reading && !arm_seen, $sformatf("%s: latch still busy %0d samples after the clear, epoch %0d armed",
                                                     name, SETTLE_SAMPLES, arm_epoch));
    if (armed || reading || arm_seen) restart();
    repeat (NUM_CHANNELS * 2 + 20) @(posedge clk);
  endtask

  // Counts before a case
  int base_missed;
  int base_count;
  int base_events;
  int base_records;

  task automatic note_counts();
    base_missed  = int'(status.missed_count);
    base_count   = int'(status.epoch_count);
    base_events  = events_seen;
    base_records = records_seen;
    records_due  = 0;
  endtask

  // Run the new grid for its epochs and compare everything latched since the counts were noted
  task automatic check_grid(string name, sample_n_t kept[$], sample_n_t first, int period);
    sample_n_t want[$];
    sample_n_t deadline;
    want = kept;
    for (int k = 0; k < NEW_EPOCHS; k++) want.push_back(first + sample_n_t'(k * period));
    $display("meas_realign: %s, new grid from %0d every %0d, %0d epochs kept", name, first, period, kept.size());
    wait (now_sample >= want[$] + 20);
    deadline = now_sample + sample_n_t'(SETTLE_SAMPLES);
    while ((armed || reading) && now_sample < deadline) @(posedge clk);
    check(armed_epochs.size() == want.size(), $sformatf("%s: %0d epochs latched, want %0d", name, armed_epochs.size(),
                                                         want.size()));
    for (int k = 0; k < want.size(); k++) begin
      check(k < armed_epochs.size() && armed_epochs[k] == want[k], $sformatf(
            "%s: epoch %0d at %0d, want %0d", name, k, (k < armed_epochs.size()) ? armed_epochs[k] : '0, want[k]));
    end
    check(int'(status.missed_count) == base_missed, $sformatf("%s: missed_count %0d, was %0d", name,
                                                              int'(status.missed_count), base_missed));
    check(int'(status.epoch_count) - base_count == want.size(), $sformatf(
          "%s: epoch_count rose by %0d, want %0d", name, int'(status.epoch_count) - base_count, want.size()));
    check(events_seen - base_events == want.size(), $sformatf("%s: %0d epoch events", name, events_seen - base_events));
    check(status.last_epoch == want[$], $sformatf("%s: last_epoch %0d, want %0d", name, status.last_epoch, want[$]));
    check(records_seen - base_records == records_due, $sformatf("%s: %0d records, want %0d", name,
                                                                records_seen - base_records, records_due));
    $display("meas_realign: %s, %0d epochs, missed_count %0d", name, armed_epochs.size(), status.missed_count);
  endtask

  // Clear while an epoch is armed, set a new schedule at once and expect it taken up when the latch is idle
  task automatic realign_armed(string name, bit from_kept, longint offset);
    sample_n_t enable_sample;
    sample_n_t start;
    sample_n_t kept[$];
    sample_n_t take_low;
    sample_n_t take_high;
    sample_n_t first;
    sample_n_t deadline;
    int old_period;
    old_period = $urandom_range(600, 300);
    $display("meas_realign: %s, old period %0d", name, old_period);
    enable_at(100, old_period, 1'b0, enable_sample, start);
    armed_epochs.delete();
    wait (armed_epochs.size() >= 2);

    // Keep the armed epoch and drop the ones before it
    note_counts();
    kept.delete();
    kept.push_back(armed_epochs[1]);
    armed_epochs.delete();
    armed_epochs.push_back(kept[0]);
    @(posedge clk);
    cfg.enable <= 1'b0;
    repeat (2) @(posedge clk);
    if (from_kept) enable_at(longint'(kept[0]) + offset, NEW_PERIOD, 1'b1, enable_sample, start);
    else enable_at(offset, NEW_PERIOD, 1'b0, enable_sample, start);
    deadline = now_sample + sample_n_t'(SETTLE_SAMPLES);
    while ((armed || reading) && now_sample < deadline) @(posedge clk);

    // Allow the idle sample one either way, as the mirror may see a slot start the latch does not
    take_low  = first_epoch(idle_sample - 1, start, NEW_PERIOD);
    take_high = first_epoch(idle_sample + 1, start, NEW_PERIOD);
    first = take_low;
    if (take_low != take_high) begin
      deadline = take_high + sample_n_t'(SETTLE_SAMPLES);
      while (armed_epochs.size() < 2 && now_sample < deadline) @(posedge clk);
      if (armed_epochs.size() >= 2 && armed_epochs[1] == take_high) first = take_high;
    end
    check_grid(name, kept, first, NEW_PERIOD);
    disable_and_settle(name);
  endtask

  string seed_name;
  int unsigned seed;

  initial if (selected) begin
    sample_n_t enable_sample;
    sample_n_t start;
    sample_n_t kept[$];
    int old_period;
    int far;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_of(seed_name);
    void'($urandom(seed));
    $display("meas_realign: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    cycle = 0;
    errors = 0;
    checks = 0;
    records_seen = 0;
    events_seen = 0;
    records_due = 0;
    slot_phase = 0;
    now_sample = 48'h0000_FFFF_FE00 + 48'($urandom_range(255, 0));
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

    // Start far ahead, clear, then start close
    far = $urandom_range(2_000_000, 1_000_000);
    $display("meas_realign: far start, %0d samples ahead, period 1000", far);
    note_counts();
    armed_epochs.delete();
    kept.delete();
    enable_at(far, 1000, 1'b0, enable_sample, start);
    repeat (CLEAR_CYCLES) @(posedge clk);
    cfg.enable <= 1'b0;
    repeat (CLEAR_CYCLES) @(posedge clk);
    check(armed_epochs.size() == 0, $sformatf("far start: epoch %0d armed", (armed_epochs.size() != 0) ?
                                              armed_epochs[0] : '0));
    enable_at(100, NEW_PERIOD, 1'b0, enable_sample, start);
    check_grid("far start", kept, first_epoch(enable_sample, start, NEW_PERIOD), NEW_PERIOD);
    disable_and_settle("far start");

    // Clear a running schedule between epochs and start a new one
    old_period = $urandom_range(600, 300);
    $display("meas_realign: between epochs, old period %0d", old_period);
    enable_at(100, old_period, 1'b0, enable_sample, start);
    armed_epochs.delete();
    wait (armed_epochs.size() >= 2 && !armed && !reading);
    repeat (CYCLES_PER_SAMPLE) @(posedge clk);
    note_counts();
    armed_epochs.delete();
    kept.delete();
    cfg.enable <= 1'b0;
    repeat (CLEAR_CYCLES) @(posedge clk);
    enable_at(100, NEW_PERIOD, 1'b0, enable_sample, start);
    check_grid("between epochs", kept, first_epoch(enable_sample, start, NEW_PERIOD), NEW_PERIOD);
    disable_and_settle("between epochs");

    // Clear while an epoch is armed, which is still latched, and start well ahead
    realign_armed("while armed", 1'b0, 100);

    // Start so close to the armed epoch that the take-up moves it one period on
    realign_armed("near start while armed", 1'b1, 5);

    // Start in the past with a grid point just after the armed epoch
    realign_armed("past start while armed", 1'b1, 5 - 80 * NEW_PERIOD);

    $display("meas_realign: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end
end
