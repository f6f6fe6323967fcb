// Measurement schedule across the wrap of the sample count

if (1) begin : meas_wrap
  bit selected = kg_tb_test_pkg::picked("meas_wrap");

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int READ_LATENCY = 2;
  localparam int DONE_CYCLE = 14;
  localparam int FIRST_LEAD = 16;
  localparam int ARM_LEAD = 3;
  localparam int ARM_WINDOW = 16;
  localparam int SETTLE_SAMPLES = 50;
  localparam int RUN_PERIOD = 12;
  localparam int PERIODS_AFTER_WRAP = 10;
  localparam int GRID_EPOCHS = 6;
  localparam sample_n_t HALF_RANGE = sample_n_t'(1) << (SAMPLE_N_W - 1);
  localparam sample_n_t LAST_SAMPLE = '1;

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
    $fatal(1, "meas_wrap: watchdog after %0d cycles", WATCHDOG_CYCLES);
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
  logic arm_before;
  logic arm_seen;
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
    sample_n_t lead;
    sample_n_t ahead;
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

      // Check each arm against the lead and the window, counted modulo the sample count
      if (capture.arm && !arm_before) begin
        check(!armed && !reading, $sformatf("epoch %0h armed while the latch was busy", capture.epoch_sample));
        lead = capture.epoch_sample - seen_before_last;
        check(lead >= ARM_LEAD && lead <= ARM_WINDOW, $sformatf(
              "epoch %0h armed at sample %0h", capture.epoch_sample, seen_before_last));
        armed = 1'b1;
        model_epoch = capture.epoch_sample;
        armed_epochs.push_back(capture.epoch_sample);
      end
      if (armed && done_countdown != 0) check(capture.arm && capture.epoch_sample == model_epoch, "arm dropped early");

      // Copy every channel in the epoch slot
      if (slot_bus.slot_start && armed && done_countdown < 0) begin
        ahead = model_epoch - slot_bus.sample_n;
        check(ahead < HALF_RANGE, $sformatf("arm of epoch %0h held past it", model_epoch));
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

      // The latch is idle again two cycles after the last answer
      if (idle_countdown > 0) begin
        idle_countdown--;
        if (idle_countdown == 0) begin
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

  assign arm_seen = capture.arm;

  // Count records and events
  int records_seen;
  int events_seen;
  always @(posedge clk) begin
    if (rst_n && records.valid && records.ready) records_seen++;
    if (rst_n && epoch_event) events_seen++;
  end

  // First grid point at or after the enable sample plus the lead, where a start less than half the
  // count after that reference is ahead of it and any other start is in the past
  function automatic sample_n_t first_epoch(sample_n_t enable_sample, sample_n_t start, int period);
    sample_n_t reference;
    sample_n_t after;
    sample_n_t behind;
    longint steps;
    reference = enable_sample + sample_n_t'(FIRST_LEAD);
    after = start - reference;
    if (after < HALF_RANGE) return start;
    behind = reference - start;
    steps = (longint'(behind) + period - 1) / period;
    return start + sample_n_t'(steps * period);
  endfunction

  // What the latch does with an epoch d = epoch - current samples ahead, counted modulo the count
  typedef enum {
    EPOCH_ARM,
    EPOCH_WAIT,
    EPOCH_MISS
  } epoch_action_e;

  function automatic epoch_action_e epoch_action(sample_n_t epoch, sample_n_t current);
    sample_n_t distance;
    distance = epoch - current;
    if (distance >= sample_n_t'(ARM_LEAD) && distance <= sample_n_t'(ARM_WINDOW)) return EPOCH_ARM;
    if (distance > sample_n_t'(ARM_WINDOW) && distance <= HALF_RANGE + sample_n_t'(ARM_WINDOW)) return EPOCH_WAIT;
    return EPOCH_MISS;
  endfunction

  sample_n_t taken_up_at;

  // Set the schedule in the middle of a slot so the enable sample is unambiguous
  task automatic enable_at(sample_n_t start, int period, output sample_n_t enable_sample);
    while (slot_phase != 3) @(posedge clk);
    cfg.start_sample <= start;
    cfg.period <= period;
    cfg.enable <= 1'b1;
    @(posedge clk);
    enable_sample = now_sample;
    taken_up_at = enable_sample;
  endtask

  // Move the sample count while the latch is idle and its schedule is off
  task automatic jump_to(sample_n_t sample);
    while (slot_phase != 3) @(posedge clk);
    now_sample = sample;
    repeat (2 * CYCLES_PER_SAMPLE) @(posedge clk);
    $display("meas_wrap: sample count moved to %0h", now_sample);
  endtask

  // Clear the enable and wait until the latch is idle
  task automatic disable_and_settle(string name);
    longint deadline;
    cfg.enable <= 1'b0;
    deadline = cycle + SETTLE_SAMPLES * CYCLES_PER_SAMPLE;
    while ((armed || reading || arm_seen) && cycle < deadline) @(posedge clk);
    check(!armed && !reading && !arm_seen, $sformatf("%s: latch still busy %0d samples after the clear", name,
                                                        SETTLE_SAMPLES));
    repeat (NUM_CHANNELS * 2 + 20) @(posedge clk);
  endtask

  // Run a schedule and compare every epoch latched with the grid of the model
  task automatic run_grid(string name, sample_n_t start, int period, int epochs, output sample_n_t first);
    sample_n_t enable_sample;
    sample_n_t want;
    longint deadline;
    int base_missed;
    int base_count;
    int base_events;
    int base_records;
    base_missed = int'(status.missed_count);
    base_count = int'(status.epoch_count);
    base_events = events_seen;
    base_records = records_seen;
    records_due = 0;
    armed_epochs.delete();

    enable_at(start, period, enable_sample);
    first = first_epoch(enable_sample, start, period);
    $display("meas_wrap: %s, start %0h, period %0d, enabled at %0h, first epoch %0h, %0d epochs", name, start,
             period, enable_sample, first, epochs);
    deadline = cycle + (longint'(sample_n_t'(first - enable_sample)) + longint'(period) * epochs + SETTLE_SAMPLES) *
        CYCLES_PER_SAMPLE;
    while (armed_epochs.size() < epochs && cycle < deadline) @(posedge clk);
    disable_and_settle(name);

    check(armed_epochs.size() >= epochs, $sformatf("%s: %0d epochs latched, want %0d", name, armed_epochs.size(),
                                                    epochs));
    for (int k = 0; k < armed_epochs.size(); k++) begin
      want = first + sample_n_t'(longint'(k) * period);
      check(armed_epochs[k] == want, $sformatf("%s: epoch %0d at %0h, want %0h", name, k, armed_epochs[k], want));
    end
    check(int'(status.missed_count) == base_missed, $sformatf("%s: missed_count %0d, was %0d", name,
                                                              int'(status.missed_count), base_missed));
    check(int'(status.epoch_count) - base_count == armed_epochs.size(), $sformatf(
          "%s: epoch_count rose by %0d for %0d epochs", name, int'(status.epoch_count) - base_count,
          armed_epochs.size()));
    check(events_seen - base_events == armed_epochs.size(), $sformatf("%s: %0d epoch events", name,
                                                                       events_seen - base_events));
    if (armed_epochs.size() != 0)
      check(status.last_epoch == armed_epochs[$], $sformatf("%s: last_epoch %0h, want %0h", name, status.last_epoch,
                                                            armed_epochs[$]));
    check(records_seen - base_records == records_due, $sformatf("%s: %0d records, want %0d", name,
                                                                records_seen - base_records, records_due));
    $display("meas_wrap: %s, %0d epochs, last %0h, missed_count %0d", name, armed_epochs.size(),
             (armed_epochs.size() != 0) ? armed_epochs[$] : '0, status.missed_count);
  endtask

  // Run a schedule through the wrap and on for some periods after it
  task automatic run_across(string name, sample_n_t start);
    sample_n_t first;
    int epochs;
    epochs = int'((LAST_SAMPLE - start) / RUN_PERIOD) + 1 + PERIODS_AFTER_WRAP + 1;
    run_grid(name, start, RUN_PERIOD, epochs, first);
    check(first == start, $sformatf("%s: model put the first epoch at %0h", name, first));
    check(armed_epochs.size() >= epochs && armed_epochs[epochs-1] >= sample_n_t'(PERIODS_AFTER_WRAP * RUN_PERIOD) &&
            armed_epochs[epochs-1] < HALF_RANGE, $sformatf("%s: no epoch %0d periods after the wrap", name,
                                                           PERIODS_AFTER_WRAP));
  endtask

  // Take up a start an exact distance after the reference, which is the enable sample plus the lead
  task automatic start_after_reference(string name, sample_n_t after, int period, output sample_n_t start,
                                       output sample_n_t first);
    sample_n_t reference;
    while (slot_phase != 3) @(posedge clk);
    reference = now_sample + sample_n_t'(FIRST_LEAD);
    start = reference + after;
    if (first_epoch(now_sample, start, period) == start) begin
      waiting_start(name, start, period);
      first = start;
    end else begin
      run_grid(name, start, period, GRID_EPOCHS, first);
    end
    check(taken_up_at + sample_n_t'(FIRST_LEAD) == reference, $sformatf(
          "%s: taken up at %0h, not at %0h", name, taken_up_at, reference - sample_n_t'(FIRST_LEAD)));
  endtask

  // Take up a start that the model puts far ahead, and check that nothing is armed or missed
  task automatic waiting_start(string name, sample_n_t start, int period);
    sample_n_t enable_sample;
    int base_missed;
    base_missed = int'(status.missed_count);
    armed_epochs.delete();
    enable_at(start, period, enable_sample);
    $display("meas_wrap: %s, start %0h, period %0d, enabled at %0h, waits %0h samples", name, start, period,
             enable_sample, start - enable_sample);
    check(epoch_action(start, enable_sample) == EPOCH_WAIT, $sformatf("%s: model does not wait", name));
    repeat (4 * ARM_WINDOW * CYCLES_PER_SAMPLE) @(posedge clk);
    check(armed_epochs.size() == 0 && int'(status.missed_count) == base_missed, $sformatf(
          "%s: %0d epochs armed, missed_count %0d, was %0d", name, armed_epochs.size(), int'(status.missed_count),
          base_missed));
  endtask

  // Move the count back so the waiting epoch lies a distance ahead of the next slot, and compare the
  // latch with the model. The count steps back here only to reach distances past half the count
  task automatic epoch_at_distance(string name, sample_n_t epoch, sample_n_t distance);
    int base_missed;
    epoch_action_e want;
    want = epoch_action(epoch, epoch - distance);
    base_missed = int'(status.missed_count);
    while (slot_phase != 3) @(posedge clk);
    now_sample = epoch - distance - 1'b1;
    repeat (2 * CYCLES_PER_SAMPLE) @(posedge clk);
    $display("meas_wrap: %s, epoch %0h at distance %0h from sample %0h, model %s, missed_count %0d, was %0d", name,
             epoch, distance, epoch - distance, want.name(), int'(status.missed_count), base_missed);
    check(armed_epochs.size() == 0, $sformatf("%s: %0d epochs armed", name, armed_epochs.size()));
    if (want == EPOCH_MISS) begin
      check(int'(status.missed_count) > base_missed, $sformatf("%s: epoch %0h not counted missed", name, epoch));
    end else begin
      check(int'(status.missed_count) == base_missed, $sformatf("%s: epoch %0h counted missed", name, epoch));
    end
  endtask

  string seed_name;
  int unsigned seed;

  initial if (selected) begin
    sample_n_t start;
    sample_n_t first;
    int period;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_of(seed_name);
    void'($urandom(seed));
    $display("meas_wrap: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);

    cycle = 0;
    errors = 0;
    checks = 0;
    records_seen = 0;
    events_seen = 0;
    records_due = 0;
    slot_phase = 0;
    now_sample = LAST_SAMPLE - 48'd260 + 48'($urandom_range(15, 0));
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

    // Run across the wrap with an epoch on the last sample, then with one on sample zero
    run_across("epoch on the last sample", LAST_SAMPLE - sample_n_t'(16 * RUN_PERIOD));
    jump_to(LAST_SAMPLE - 48'd260 + 48'($urandom_range(15, 0)));
    run_across("epoch on sample zero", LAST_SAMPLE - sample_n_t'(16 * RUN_PERIOD - 1));

    // Take up a start after the wrap before it
    jump_to(LAST_SAMPLE - 48'd100 + 48'($urandom_range(7, 0)));
    start = sample_n_t'(50);
    run_grid("start after the wrap", start, RUN_PERIOD, GRID_EPOCHS, first);
    check(first == start && armed_epochs.size() != 0 && armed_epochs[0] == start, $sformatf(
          "start after the wrap: first epoch %0h, want %0h", (armed_epochs.size() != 0) ? armed_epochs[0] : '0, start));

    // Take a start more than half the count ahead as past, from the lower half of the count
    jump_to({16'($urandom_range(16'h7FFF, 16'h1000)), 32'($urandom())});
    period = $urandom_range(400, 100);
    start = now_sample + HALF_RANGE + sample_n_t'(1000);
    run_grid("start half the count ahead", start, period, 4, first);
    check(first != start, $sformatf("start half the count ahead: model kept the start %0h", start));

    // Take a start before the wrap after it, as past
    jump_to(sample_n_t'($urandom_range(20, 5)));
    period = $urandom_range(40, 12);
    start = LAST_SAMPLE - sample_n_t'($urandom_range(200, 50));
    run_grid("past start before the wrap", start, period, GRID_EPOCHS, first);
    check(first != start && first < HALF_RANGE, $sformatf("past start before the wrap: model put the first epoch at %0h",
                                                           first));

    // Take up starts at half the count after the reference and a sample either side
    jump_to({16'($urandom_range(16'hFFFF, 16'h0001)), 32'($urandom())});
    period = $urandom_range(100, 12);
    start_after_reference("start half the count less one after the reference", HALF_RANGE - 1'b1, period, start,
                          first);
    check(first == start, $sformatf("start half the count less one: model moved the start %0h", start));

    // Step the count back under the waiting epoch to the last distance that waits, then one more
    epoch_at_distance("epoch half the count and 16 ahead", start, HALF_RANGE + sample_n_t'(ARM_WINDOW));
    epoch_at_distance("epoch half the count and 17 ahead", start, HALF_RANGE + sample_n_t'(ARM_WINDOW + 1));
    disable_and_settle("epoch half the count and 17 ahead");

    jump_to({16'($urandom_range(16'hFFFF, 16'h0001)), 32'($urandom())});
    period = $urandom_range(100, 12);
    start_after_reference("start half the count after the reference", HALF_RANGE, period, start, first);
    check(first != start, $sformatf("start half the count: model kept the start %0h", start));

    jump_to({16'($urandom_range(16'hFFFF, 16'h0001)), 32'($urandom())});
    period = $urandom_range(100, 12);
    start_after_reference("start half the count and one after the reference", HALF_RANGE + 1'b1, period, start,
                          first);
    check(first != start, $sformatf("start half the count and one: model kept the start %0h", start));

    $display("meas_wrap: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end
end
