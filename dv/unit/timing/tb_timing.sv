// 1PPS steering and time-mark testbench

module tb_timing;
  timeunit 1ps; timeprecision 1ps;

  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  // Testbench processes update their own state in order, with blocking assignments.
  /* verilator lint_off BLKSEQ */

  localparam longint CPS = CYCLES_PER_SAMPLE;
  localparam int HALF_PERIOD_PS = 1528;
  localparam int WATCHDOG = 3_000_000;
  localparam longint START_SAMPLE = 64'h1_0000_0000 - 64'd700;
  localparam longint WRAP = 64'h1_0000_0000_0000;
  localparam longint HALF_RANGE = WRAP / 2;
  localparam int SCHEDULE_SETTLE = 4;

  logic clk;
  logic rst_n;
  kg_slot_if slot ();
  logic time_mark_in;
  logic pps_out;
  pps_cfg_t pps_cfg;
  pps_status_t pps_status;
  time_mark_status_t time_mark_status;
  logic time_mark_event;
  logic pps_event;

  string test_name;
  int passed;
  int failed;
  int cycle;

  kg_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot            (slot),
      .time_mark_in    (time_mark_in),
      .pps_out         (pps_out),
      .pps_cfg         (pps_cfg),
      .pps_status      (pps_status),
      .time_mark_status(time_mark_status),
      .time_mark_event (time_mark_event),
      .pps_event       (pps_event)
  );

  kg_time_mark_source u_mark (.mark(time_mark_in));

  // Named seeds
  int unsigned rng_state;

  function automatic int unsigned seed_from_name(string name);
    int unsigned hash;
    hash = 32'd2166136261;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ int'(name[i])) * 32'd16777619;
    return hash;
  endfunction

  function automatic int random_range(int low, int high);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return low + int'(rng_state % (high - low + 1));
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", test_name, what);
    end
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
  end

  // Slot bus with uniform slots, crossing a 32-bit sample boundary. The model counts samples past the
  // 48-bit wrap in sample_count, and the unit sees them modulo the counter
  longint sample_count;
  sample_n_t sample_now;
  int slot_cycle;
  bit restart_request;
  longint restart_sample;
  longint edge_time[$];
  longint edge_slot[$];

  assign sample_now = SAMPLE_N_W'(sample_count);
  assign slot.sample_n = sample_now;
  assign slot.cycle = CYCLE_IN_SLOT_W'(slot_cycle);
  assign slot.slot_start = (slot_cycle == 0);
  assign slot.sample = '0;

  initial begin
    sample_count = START_SAMPLE;
    slot_cycle = 0;
    restart_request = 1'b0;
  end

  always @(posedge clk) begin
    if (restart_request) begin
      slot_cycle   <= 0;
      sample_count <= restart_sample;
    end else if (slot_cycle == CPS - 1) begin
      slot_cycle   <= 0;
      sample_count <= sample_count + 1;
    end else begin
      slot_cycle <= slot_cycle + 1;
    end
  end

  // Slot time in core cycles of the cycle that starts at each edge
  function automatic longint slot_time();
    return sample_count * CPS + longint'(slot_cycle);
  endfunction

  // Samples from one counter value forward to another, modulo the counter
  function automatic longint distance(sample_n_t from, sample_n_t to);
    return longint'(SAMPLE_N_W'(to - from));
  endfunction

  always @(posedge clk) begin
    #1;
    edge_time.push_back($time - 1);
    edge_slot.push_back(slot_time());
    if (edge_time.size() > 64) begin
      void'(edge_time.pop_front());
      void'(edge_slot.pop_front());
    end
  end

  // Slot time of a counter value at or after the current sample
  function automatic longint time_ahead(sample_n_t sample_n, int slot_cycle_value);
    return (sample_count + distance(sample_now, sample_n)) * CPS + longint'(slot_cycle_value);
  endfunction

  // Slot time of a counter value at or before the current sample
  function automatic longint time_behind(sample_n_t sample_n, int slot_cycle_value);
    return (sample_count - distance(sample_n, sample_now)) * CPS + longint'(slot_cycle_value);
  endfunction

  // 1PPS reference model, stepped once per cycle
  typedef enum {
    MODEL_OFF,
    MODEL_WAIT_EDGE,
    MODEL_WAIT_END,
    MODEL_DONE
  } model_state_e;

  typedef struct {
    longint first;
    longint period;
    longint correction;
    longint written;
  } steer_t;

  model_state_e model_state;
  longint model_next;
  longint model_end;
  longint model_period;
  longint model_correction;
  bit model_pending;
  steer_t model_steer;
  longint expected_edges[$];
  longint actual_edges[$];
  int actual_widths[$];
  int run_length;
  bit pps_active_last;
  int ambiguous;

  function automatic void model_reset();
    model_state = MODEL_OFF;
    model_pending = 1'b0;
    expected_edges.delete();
    actual_edges.delete();
    actual_widths.delete();
    run_length = 0;
    pps_active_last = 1'b0;
  endfunction

  // A written sample is taken when it lies 2 to 2^47 - 1 samples after the sample of the pulse end
  function automatic bit written_ahead(sample_n_t written, longint end_sample);
    longint ahead;
    ahead = distance(SAMPLE_N_W'(end_sample), written);
    return ahead >= 2 && ahead < HALF_RANGE;
  endfunction

  // The unit may decide up to SCHEDULE_SETTLE cycles after the pulse end, so count a written time that
  // the rule takes at one end of that span and drops at the other as ambiguous
  function automatic void model_schedule(longint now);
    sample_n_t written_sample;
    bit taken_early;
    bit taken_late;
    bit use_time;
    use_time = 1'b0;
    if (model_pending) begin
      model_pending    = 1'b0;
      model_period     = model_steer.period;
      model_correction = model_steer.correction;
      written_sample   = SAMPLE_N_W'(model_steer.first / CPS);
      taken_early      = written_ahead(written_sample, now / CPS);
      taken_late       = written_ahead(written_sample, (now + SCHEDULE_SETTLE) / CPS);
      if (taken_early && taken_late) use_time = 1'b1;
      else if (taken_early != taken_late) ambiguous++;
    end
    if (use_time) begin
      model_next  = (now / CPS + distance(SAMPLE_N_W'(now / CPS), written_sample)) * CPS + model_steer.first % CPS;
      model_state = MODEL_WAIT_EDGE;
    end else if (model_period == 0) begin
      model_state = MODEL_DONE;
    end else begin
      model_next  = model_next + model_period * CPS + model_correction;
      model_state = MODEL_WAIT_EDGE;
    end
  endfunction

  function automatic void model_step(longint now, bit wrote, steer_t steer);
    if (wrote) begin
      model_pending = 1'b1;
      model_steer   = steer;
    end
    case (model_state)
      MODEL_WAIT_EDGE: begin
        if (now == model_next) begin
          expected_edges.push_back(now);
          model_end   = now + longint'(pps_cfg.width) + 1;
          model_state = MODEL_WAIT_END;
        end
      end
      MODEL_WAIT_END: if (now == model_end) model_schedule(now);
      MODEL_DONE: if (model_pending) model_schedule(now);
      default: ;
    endcase
  endfunction

  function automatic void model_enable(longint now);
    model_state      = MODEL_WAIT_EDGE;
    model_next       = time_ahead(pps_cfg.first_sample, int'(pps_cfg.cycle));
    model_period     = longint'(pps_cfg.period);
    model_correction = longint'(pps_cfg.correction);
    model_pending    = 1'b0;
  endfunction

  // Watch the pulse: its edge cycle, its width and the status
  function automatic void monitor_step(longint now);
    bit active;
    active = pps_out ^ pps_cfg.polarity;
    if (pps_event) begin
      actual_edges.push_back(now - 1);
      check(pps_status.pps_last_sample == SAMPLE_N_W'((now - 1) / CPS) &&
            pps_status.pps_last_cycle == CYCLE_IN_SLOT_W'((now - 1) % CPS),
            $sformatf("status shows %0d/%0d after the edge at %0d", pps_status.pps_last_sample,
                      pps_status.pps_last_cycle, now - 1));
      if (pps_cfg.width != '0) check(active && !pps_active_last, "event without a leading edge");
      run_length = 0;
    end
    if (active) run_length++;
    if (pps_active_last && !active && pps_cfg.enable) actual_widths.push_back(run_length);
    if (!pps_event && active && !pps_active_last) check(1'b0, $sformatf("leading edge without event at %0d", now));
    pps_active_last = active;
  endfunction

  // One cycle of the test: monitor, drive, then step the model
  bit steer_now;
  steer_t steer_values;

  task automatic tick();
    longint now;
    @(negedge clk);
    now = slot_time();
    monitor_step(now);
    if (steer_now) begin
      pps_cfg.first_sample = SAMPLE_N_W'(steer_values.first / CPS);
      pps_cfg.cycle        = CYCLE_IN_SLOT_W'(steer_values.first % CPS);
      pps_cfg.period       = 32'(steer_values.period);
      pps_cfg.correction   = 16'(steer_values.correction);
      pps_cfg.steer_write  = 1'b1;
      steer_values.written = now;
    end else begin
      pps_cfg.steer_write = 1'b0;
    end
    model_step(now, steer_now, steer_values);
    steer_now = 1'b0;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  function automatic void compare_edges(string label);
    check(actual_edges.size() == expected_edges.size(),
          $sformatf("%s: %0d edges, expected %0d", label, actual_edges.size(), expected_edges.size()));
    for (int k = 0; k < actual_edges.size() && k < expected_edges.size(); k++) begin
      check(actual_edges[k] == expected_edges[k],
            $sformatf("%s: edge %0d at %0d, expected %0d", label, k, actual_edges[k], expected_edges[k]));
    end
    foreach (actual_widths[k]) begin
      check(actual_widths[k] == int'(pps_cfg.width),
            $sformatf("%s: pulse %0d lasted %0d cycles, width %0d", label, k, actual_widths[k], pps_cfg.width));
    end
    $display("%s: %s: %0d edges and %0d widths checked", test_name, label, actual_edges.size(), actual_widths.size());
  endfunction

  // Start the output with a first time some samples ahead, at a random cycle unless one is given
  task automatic start_pps(int ahead, int period, int correction, int width, bit polarity, int first_cycle = -1);
    pps_cfg.enable = 1'b0;
    model_state = MODEL_OFF;
    tick();
    model_reset();
    pps_cfg.polarity = polarity;
    pps_cfg.first_sample = sample_now + SAMPLE_N_W'(ahead);
    pps_cfg.cycle = CYCLE_IN_SLOT_W'(random_range(0, int'(CPS) - 1));
    if (first_cycle >= 0) pps_cfg.cycle = CYCLE_IN_SLOT_W'(first_cycle);
    pps_cfg.period = 32'(period);
    pps_cfg.correction = 16'(correction);
    pps_cfg.width = 16'(width);
    tick();
    check(pps_out == polarity, "idle level while disabled");
    pps_cfg.enable = 1'b1;
    model_enable(slot_time());
  endtask

  task automatic stop_pps();
    pps_cfg.enable = 1'b0;
    model_state = MODEL_OFF;
    tick();
    tick();
    check(pps_out == pps_cfg.polarity, "idle level after the disable");
  endtask

  // Fixed periods, widths, polarity, a single pulse and a zero width
  task automatic test_pps();
    int period;
    for (int round = 0; round < 6; round++) begin
      period = random_range(20, 200);
      start_pps(random_range(3, 40), period, 0, random_range(1, period * int'(CPS) - 16), round[0]);
      ticks(period * int'(CPS) * 5 + 900);
      stop_pps();
      compare_edges($sformatf("period %0d", period));
    end

    start_pps(10, 0, 0, 7, 1'b0);
    ticks(600);
    stop_pps();
    compare_edges("single pulse");

    start_pps(10, 30, 0, 0, 1'b0);
    ticks(30 * int'(CPS) * 4);
    stop_pps();
    check(actual_widths.size() == 0, "zero width drove the output");
    compare_edges("zero width");

    // Disable in mid-pulse
    start_pps(5, 50, 3, 400, 1'b1);
    while (pps_out == pps_cfg.polarity) tick();
    ticks(100);
    pps_cfg.enable = 1'b0;
    tick();
    tick();
    check(pps_out == 1'b1, "active-low output back high one cycle after the disable");
  endtask

  // Seconds of steering with corrections and writes around each pulse end
  task automatic test_steer();
    int period;
    int width;
    int limit;
    int choice;
    longint last_edge;
    longint pulse_end;
    longint write_at;
    period = 4000;
    width = random_range(50, 2000);
    limit = period * int'(CPS) / 2 - width;
    if (limit > 32767) limit = 32767;
    ambiguous = 0;
    start_pps(20, period, random_range(-limit, limit), width, 1'b0);
    for (int second = 0; second < 12; second++) begin

      // Wait for the next edge
      last_edge = actual_edges.size();
      while (actual_edges.size() == last_edge) tick();
      last_edge = actual_edges[$];
      pulse_end = last_edge + longint'(width) + 1;

      // Choose when to write and what
      choice = second % 6;
      steer_values.period = longint'(period + random_range(-40, 40));
      steer_values.correction = longint'(random_range(-limit, limit));
      if (second == 6) steer_values.correction = -longint'(limit);
      if (second == 7) steer_values.correction = longint'(limit);
      case (choice)
        0: begin
          write_at = last_edge + 2 + longint'(random_range(0, width - 2));
          steer_values.first = last_edge + steer_values.period * CPS + longint'(random_range(-3000, 3000));
        end
        1: begin
          write_at = pulse_end;
          steer_values.first = last_edge + steer_values.period * CPS + longint'(random_range(-3000, 3000));
        end
        2: begin
          write_at = pulse_end + 1;
          steer_values.first = last_edge + 2 * steer_values.period * CPS + longint'(random_range(-3000, 3000));
        end
        3: begin
          write_at = last_edge + 2 + longint'(random_range(0, width - 2));
          steer_values.first = last_edge - 40 * CPS;
        end
        4: begin
          write_at = pulse_end + longint'(random_range(100, 8000));
          steer_values.first = last_edge + 2 * steer_values.period * CPS + longint'(random_range(-3000, 3000));
        end
        default: write_at = -1;
      endcase

      // Write in exactly the chosen cycle
      if (write_at >= 0) begin
        while (slot_time() < write_at - 1) tick();
        steer_now = 1'b1;
        tick();
        $display("%s: second %0d, write kind %0d at %0d: period %0d, correction %0d", test_name, second, choice,
                 steer_values.written, steer_values.period, steer_values.correction);
      end
    end
    ticks(period * int'(CPS) / 2);
    check(ambiguous == 0, "a written time fell between the rules");
    stop_pps();
    compare_edges("steering");
    test_carry();
  endtask

  // Corrections whose cycles complete the first pulse's cycle to exactly one sample
  task automatic test_carry();
    int period;
    int correction;
    for (int first_cycle = 1; first_cycle < int'(CPS); first_cycle++) begin
      period = random_range(20, 40);
      correction = int'(CPS) - first_cycle + random_range(-3, 3) * int'(CPS);
      start_pps(random_range(3, 10), period, correction, random_range(1, 30), first_cycle[0], first_cycle);
      ticks(period * int'(CPS) * 3 + 200);
      stop_pps();
      compare_edges($sformatf("carry from cycle %0d, correction %0d", first_cycle, correction));
    end
  endtask

  // Time marks at random times, with overrun and acknowledge
  longint mark_rises[$];
  int marks_seen;
  int events_seen;

  always @(posedge clk) if (rst_n && time_mark_event) events_seen++;

  function automatic longint stamp_for(longint rise);
    for (int k = edge_time.size() - 1; k >= 0; k--) begin
      if (edge_time[k] < rise) return edge_slot[k];
    end
    return -1;
  endfunction

  task automatic mark_at(longint delay_ps, longint width_ps);
    fork
      u_mark.emit(delay_ps, width_ps);
    join_none
  endtask

  task automatic expect_stamp(longint stamp, string label);
    check(time_behind(time_mark_status.sample_n, int'(time_mark_status.cycle)) == stamp,
          $sformatf("%s: stamp %0d/%0d, expected slot time %0d", label, time_mark_status.sample_n,
                    time_mark_status.cycle, stamp));
  endtask

  function automatic longint offset_ps();
    return longint'(random_range(200, 2 * HALF_PERIOD_PS - 200));
  endfunction

  task automatic ack();
    @(negedge clk);
    pps_cfg.time_mark_ack = 1'b1;
    @(negedge clk);
    pps_cfg.time_mark_ack = 1'b0;
  endtask

  task automatic test_mark();
    longint rise;
    longint stamp;
    int count_before;
    int events_before;
    for (int k = 0; k < 40; k++) begin

      // One mark, read, then acknowledged
      @(posedge clk);
      count_before = int'(time_mark_status.count);
      events_before = events_seen;
      mark_at(longint'(random_range(0, 200)) * 2 * HALF_PERIOD_PS + offset_ps(), longint'(random_range(3, 40)) * 2 *
              HALF_PERIOD_PS);
      wait (u_mark.rise_times.size() > 0);
      rise = u_mark.rise_times.pop_front();
      repeat (5) @(negedge clk);
      check(time_mark_status.pending && !time_mark_status.overrun, "pending after one mark");
      check(int'(time_mark_status.count) == count_before + 1, "count after one mark");
      check(events_seen == events_before + 1, "one event for one mark");
      stamp = stamp_for(rise);
      expect_stamp(stamp, $sformatf("mark %0d", k));
      wait (time_mark_in == 1'b0);

      // A second mark before the acknowledge sets overrun and keeps the first stamp
      if (k % 3 == 0) begin
        mark_at(longint'(random_range(3, 50)) * 2 * HALF_PERIOD_PS + offset_ps(), 3 * 2 * HALF_PERIOD_PS);
        wait (u_mark.rise_times.size() > 0);
        void'(u_mark.rise_times.pop_front());
        repeat (5) @(negedge clk);
        check(time_mark_status.pending && time_mark_status.overrun, "overrun after a second mark");
        check(events_seen == events_before + 2, "an event for the second mark");
        expect_stamp(stamp, "first stamp kept");
        wait (time_mark_in == 1'b0);
      end
      ack();
      check(!time_mark_status.pending && !time_mark_status.overrun, "acknowledge clears pending and overrun");
      repeat (random_range(2, 30)) @(negedge clk);
    end
    $display("%s: %0d marks counted, %0d events", test_name, time_mark_status.count, events_seen);
  endtask

  // Reset in mid-pulse with a mark pending, then enable and mark right after it
  task automatic test_reset();
    longint rise;
    start_pps(5, 40, -7, 300, 1'b0);
    while (pps_out == 1'b0) tick();
    mark_at(longint'(2 * HALF_PERIOD_PS) + offset_ps(), 4 * 2 * HALF_PERIOD_PS);
    ticks(20);
    check(time_mark_status.pending, "mark pending before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    void'(u_mark.rise_times.pop_front());
    repeat (3) @(negedge clk);
    check(!pps_out && !pps_event && !time_mark_event, "outputs low in reset");
    check(time_mark_status == '0 && pps_status == '0, "status cleared in reset");

    // Enable and mark in the first cycle after the reset ends
    model_reset();
    pps_cfg.first_sample = sample_now + SAMPLE_N_W'(3);
    pps_cfg.cycle = '0;
    pps_cfg.period = 32'd40;
    pps_cfg.correction = 16'sd5;
    pps_cfg.width = 16'd9;
    pps_cfg.enable = 1'b1;
    model_enable(slot_time());
    mark_at(HALF_PERIOD_PS + offset_ps(), 4 * 2 * HALF_PERIOD_PS);
    rst_n = 1'b1;
    ticks(5);
    rise = u_mark.rise_times.pop_front();
    check(time_mark_status.pending && time_mark_status.count == 16'd1, "mark in the first cycle after reset counted");
    expect_stamp(stamp_for(rise), "first mark after reset");
    ticks(40 * int'(CPS) * 3 + 100);
    stop_pps();
    compare_edges("after reset");
  endtask

  // Restart sample time at a sample, with the unit held in reset
  task automatic restart_at(longint sample);
    pps_cfg.enable = 1'b0;
    model_reset();
    @(negedge clk);
    rst_n = 1'b0;
    restart_sample = sample;
    restart_request = 1'b1;
    @(negedge clk);
    restart_request = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("%s: sample time restarted at %h", test_name, sample_now);
  endtask

  // Run until a sample, stepping the model
  task automatic run_until(longint sample);
    while (sample_count < sample) tick();
  endtask

  // Write a steer in the next cycle
  task automatic steer_at(longint first, int period);
    steer_values.first = first;
    steer_values.period = longint'(period);
    steer_values.correction = 0;
    steer_now = 1'b1;
    tick();
    $display("%s: steer to sample %h written at sample %h", test_name, SAMPLE_N_W'(first / CPS), sample_now);
  endtask

  // A pulse train that steps across the wrap of the sample counter
  task automatic wrap_train(string label, int period, int correction, int width, longint first_sample, int first_cycle);
    restart_at(WRAP - 3000);
    start_pps(int'(first_sample - sample_count), period, correction, width, 1'b0, first_cycle);
    check(pps_cfg.first_sample == SAMPLE_N_W'(first_sample), $sformatf(
          "%s: first time set to %h", label, pps_cfg.first_sample));
    run_until(WRAP + 1500);
    stop_pps();
    check(expected_edges.size() > 0 && expected_edges[$] >= WRAP * CPS, $sformatf(
          "%s: no pulse due after the wrap", label));
    compare_edges(label);
  endtask

  // Pulse trains and steer writes across the wrap, and written times 2^47 samples ahead
  task automatic test_wrap();
    int period;
    int first_cycle;
    longint first_edge;
    ambiguous = 0;

    // Step onto the last cycle before the wrap with a pulse that spans it, and onto sample 0
    wrap_train("train onto the last cycle", 400, 0, 2 * int'(CPS) + 3, WRAP - 1 - 6 * 400, int'(CPS) - 1);
    wrap_train("train onto sample 0", 400, 0, 5, WRAP - 6 * 400, 0);
    period = random_range(200, 600);
    first_cycle = random_range(0, int'(CPS) - 1);
    wrap_train($sformatf("train of period %0d", period), period, random_range(-int'(CPS) * 3, int'(CPS) * 3),
               random_range(1, 60), WRAP - 2 * period - longint'(random_range(0, period)), first_cycle);

    // Steer from before the wrap to after it, then to a time before it that is past
    restart_at(WRAP - 3000);
    start_pps(int'(WRAP - 2900 - sample_count), 1000, 0, 4, 1'b0, 0);
    run_until(WRAP - 1500);
    steer_at((WRAP + 500) * CPS, 1000);
    run_until(WRAP + 300);
    steer_at((WRAP - 500) * CPS, 1000);
    run_until(WRAP + 3200);
    stop_pps();
    compare_edges("steer across the wrap");

    // Drop a written time 2^47 samples after the pulse end and take one 2^47 - 1 after it
    restart_at(WRAP - 3000);
    start_pps(100, 1000, 0, 2, 1'b0, 0);
    while (actual_edges.size() == 0) tick();
    first_edge = actual_edges[$] / CPS;
    ticks(20);
    steer_at((first_edge + 1000 + HALF_RANGE) * CPS, 1000);
    while (actual_edges.size() == 1) tick();
    ticks(20);
    steer_at((first_edge + 2000 + HALF_RANGE - 1) * CPS, 1000);
    run_until(first_edge + 4200);
    stop_pps();
    compare_edges("written times half the counter ahead");

    check(ambiguous == 0, "a written time fell between the rules");
  endtask

  initial begin
    string seed_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "timing_pps";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    rng_state = seed_from_name({seed_name, test_name});
    if (rng_state == 0) rng_state = 1;
    passed = 0;
    failed = 0;
    events_seen = 0;
    steer_now = 1'b0;
    pps_cfg = '0;
    rst_n = 1'b0;
    model_reset();
    $display("%s: seed name %s, %0d cycles per sample", test_name, seed_name, CPS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "timing_pps":   test_pps();
      "timing_steer": test_steer();
      "timing_mark":  test_mark();
      "timing_reset": test_reset();
      "timing_wrap":  test_wrap();
      default:        check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
