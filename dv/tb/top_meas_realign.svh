// Measurement schedule re-aligned after a clear of enable

if (1) begin : top_meas_realign
  bit selected = kg_tb_test_pkg::picked("top_meas_realign");

  // Largest lead at which the latch arms an epoch, so an epoch at most this far ahead of a clear can still be latched
  localparam int ARM_LEAD = 16;
  localparam int TAKE_UP_LEAD = 16;
  // Epoch copy and readout after the epoch's slot start, in samples, rounded up with a sample of margin
  localparam int READOUT_SAMPLES = (14 + NUM_CHANNELS + 4 + 2 + CYCLES_PER_SAMPLE - 1) / CYCLES_PER_SAMPLE + 1;
  localparam int DRAIN_SAMPLES = ARM_LEAD + 40;
  // Wait after a START until the channel is active, beyond its lane booking
  localparam int START_SAMPLES = 1500;

  typedef struct {
    string name;
    longint first;
    longint period;
    longint cleared_from;
    longint cleared_to;
  } schedule_t;

  schedule_t schedules[$];

  task automatic wait_until(longint target);
    longint n;
    env.read_sample(n);
    while (n < target) begin
      env.samples(target - n);
      env.read_sample(n);
    end
  endtask

  task automatic read_status(output longint count, output longint missed, output longint last);
    logic [31:0] value;
    logic [31:0] high;
    env.read("MEAS_EPOCH_COUNT", value);
    count = longint'(value);
    env.read("MEAS_MISSED", value);
    missed = longint'(value[15:0]);
    env.read("MEAS_LAST_LO", value);
    env.read("MEAS_LAST_HI", high);
    last = {high[15:0], value};
  endtask

  // Program a schedule while enable is clear and set enable; the first epoch must be start itself
  task automatic set_schedule(string name, longint start, longint period);
    longint sample_before;
    longint sample_after;
    longint take_up;
    schedule_t schedule;
    env.write("MEAS_START_LO", start[31:0]);
    env.write("MEAS_START_HI", 32'(start[47:32]));
    env.write("MEAS_PERIOD", 32'(period));
    env.read_sample(sample_before);
    env.write("MEAS_CTRL", 1 << env.shift("MEAS_CTRL_ENABLE"));
    env.read_sample(sample_after);

    // An epoch still armed from the last clear delays the take-up until its readout ends
    take_up = sample_after;
    if (schedules.size() > 0 && schedules[schedules.size()-1].cleared_to + ARM_LEAD + READOUT_SAMPLES > take_up)
      take_up = schedules[schedules.size()-1].cleared_to + ARM_LEAD + READOUT_SAMPLES;
    env.check(start >= take_up + TAKE_UP_LEAD, $sformatf(
              "%s: start %0d at least %0d samples after the take-up at %0d at the latest (enable at [%0d, %0d])", name,
              start, TAKE_UP_LEAD, take_up, sample_before, sample_after));
    schedule.name = name;
    schedule.first = start;
    schedule.period = period;
    schedule.cleared_from = -1;
    schedule.cleared_to = -1;
    schedules.push_back(schedule);
    $display("[%0d] %s: start %0d, period %0d, enabled at sample %0d to %0d", env.cycle, name, start, period,
             sample_before, sample_after);
  endtask

  task automatic clear_enable();
    longint sample_before;
    longint sample_after;
    env.read_sample(sample_before);
    env.write("MEAS_CTRL", 0);
    env.read_sample(sample_after);
    schedules[schedules.size()-1].cleared_from = sample_before;
    schedules[schedules.size()-1].cleared_to = sample_after;
    $display("[%0d] %s: enable cleared at sample %0d to %0d", env.cycle, schedules[schedules.size()-1].name,
             sample_before, sample_after);
  endtask

  // Epoch samples of channel 0's measurement records, in arrival order
  function automatic void collect(ref longint epochs[$]);
    while (env.meas_entries.size() > 0) begin
      automatic meas_record_t record = meas_record_t'(env.meas_entries.pop_front().entry);
      if (record.channel == 0) epochs.push_back(longint'({record.sample_hi, record.sample_lo}));
    end
    env.track_entries.delete();
  endfunction

  function automatic string samples_text(longint epochs[$]);
    string text = "";
    foreach (epochs[i]) text = {text, $sformatf(" %0d", epochs[i])};
    return (text == "") ? " none" : text;
  endfunction

  // Every epoch before the clear must be latched, an epoch armed by the clear may be, and none later
  function automatic int expected(schedule_t schedule, longint sample);
    if (sample < schedule.first || (sample - schedule.first) % schedule.period != 0) return 0;
    if (schedule.cleared_from < 0 || sample < schedule.cleared_from) return 2;
    if (sample <= schedule.cleared_to + ARM_LEAD) return 1;
    return 0;
  endfunction

  function automatic void check_epochs(string name, longint epochs[$], longint count_delta, longint missed_delta,
                                       longint last);
    longint required[$];
    int unexpected = 0;
    int absent = 0;

    // Records in order and on a grid
    for (int i = 0; i < epochs.size(); i++) begin
      automatic int rank = 0;
      foreach (schedules[s]) if (expected(schedules[s], epochs[i]) > rank) rank = expected(schedules[s], epochs[i]);
      if (rank == 0 || (i > 0 && epochs[i] <= epochs[i-1])) begin
        unexpected++;
        env.check(1'b0, $sformatf("%s: epoch at sample %0d is on no grid that the schedules allow", name, epochs[i]));
      end
    end

    // Every required epoch present
    foreach (schedules[s]) begin
      automatic longint end_sample = schedules[s].cleared_from;
      for (longint e = schedules[s].first; e < end_sample; e += schedules[s].period) begin
        automatic bit found = 1'b0;
        foreach (epochs[i]) if (epochs[i] == e) found = 1'b1;
        required.push_back(e);
        if (!found) begin
          absent++;
          env.check(1'b0, $sformatf("%s: epoch %0d of schedule %s (start %0d, period %0d) not latched", name, e,
                                    schedules[s].name, schedules[s].first, schedules[s].period));
        end
      end
    end
    env.check(unexpected == 0 && absent == 0, $sformatf(
              "%s: %0d epochs latched, %0d required, %0d missing, %0d off the allowed grids", name, epochs.size(),
              required.size(), absent, unexpected));
    env.check(count_delta == epochs.size(), $sformatf(
              "%s: MEAS_EPOCH_COUNT advanced by %0d for %0d epochs with records", name, count_delta, epochs.size()));
    env.check(missed_delta == 0, $sformatf("%s: MEAS_MISSED advanced by %0d, expected 0", name, missed_delta));
    if (epochs.size() > 0)
      env.check(last == epochs[epochs.size()-1], $sformatf(
                "%s: MEAS_LAST %0d, last epoch %0d", name, last, epochs[epochs.size()-1]));
  endfunction

  task automatic drain_latch();
    longint n;
    env.read_sample(n);
    wait_until(n + DRAIN_SAMPLES);
    env.core_cycles(2000);
  endtask

  initial if (selected) begin
    automatic int satellite;
    automatic longint n;
    automatic longint count_before;
    automatic longint missed_before;
    automatic longint count;
    automatic longint missed;
    automatic longint last;
    automatic longint start;
    automatic longint epochs[$];

    env.setup("top_meas_realign", 2_000_000);
    satellite = env.add_satellite(45.0);
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.setup_rings(4096);

    // One channel, so every epoch gives one record
    env.read_sample(n);
    env.start_on_satellite(0, satellite, 0, n + 1000);
    env.samples(START_SAMPLES);
    env.meas_entries.delete();
    env.track_entries.delete();

    // Case 1: an ordinary schedule re-aligned between two of its epochs
    $display("[%0d] running schedule of period 150 re-aligned to period 90", env.cycle);
    read_status(count_before, missed_before, last);
    env.read_sample(n);
    set_schedule("period 150", n + 200, 150);

    // Clear 20 samples after the fourth epoch, so the next one lies beyond the arming lead
    wait_until(schedules[0].first + 3 * 150 + 20);
    clear_enable();

    // Start the new grid past any epoch armed before the clear and ahead of the old grid's next point
    env.read_sample(n);
    start = n + 100;
    set_schedule("period 90", start, 90);
    wait_until(start + 5 * 90 + 45);
    clear_enable();
    drain_latch();
    read_status(count, missed, last);
    collect(epochs);
    $display("[%0d] epochs latched:%s", env.cycle, samples_text(epochs));
    check_epochs("re-aligned running schedule", epochs, count - count_before, missed - missed_before, last);

    // Case 2: a schedule whose first epoch lies far ahead, cleared before it and replaced
    $display("[%0d] far schedule replaced by one of period 150", env.cycle);
    schedules.delete();
    epochs.delete();
    read_status(count_before, missed_before, last);
    env.read_sample(n);
    set_schedule("far start", n + longint'(env.random.range(1_000_000, 2_000_000)), 1000);
    env.core_cycles(400);
    clear_enable();
    env.core_cycles(400);
    env.read_sample(n);
    start = n + 100;
    set_schedule("new grid", start, 150);

    // Read the status between the sixth and seventh epochs of the new grid
    wait_until(start + 5 * 150 + 75);
    read_status(count, missed, last);
    $display("[%0d] five periods on: MEAS_EPOCH_COUNT %0d (was %0d), MEAS_MISSED %0d (was %0d), MEAS_LAST %0d",
             env.cycle, count, count_before, missed, missed_before, last);
    env.check(count - count_before == 6 && missed == missed_before && last == start + 5 * 150, $sformatf(
              "new grid from %0d: %0d epochs (expected 6), %0d missed (expected 0), last %0d (expected %0d)", start,
              count - count_before, missed - missed_before, last, start + 5 * 150));
    clear_enable();
    drain_latch();
    read_status(count, missed, last);
    collect(epochs);
    $display("[%0d] epochs latched:%s", env.cycle, samples_text(epochs));
    check_epochs("far schedule replaced", epochs, count - count_before, missed - missed_before, last);

    // The record count stands for the epoch count only while the channel stays active
    begin
      automatic logic [31:0] active;
      env.read("MGR_ACTIVE_LO", active);
      env.check(active[0], $sformatf("channel 0 active to the end, MGR_ACTIVE_LO %h", active));
    end
    env.finish();
  end
end
