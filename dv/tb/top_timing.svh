// 1PPS steering and time marks at the top level

if (1) begin : top_pps
  bit selected = kg_tb_test_pkg::picked("top_pps");

  localparam longint PERIOD = 4000;
  localparam int PULSES = 9;

  longint edges[$];
  longint widths[$];
  longint rise_cycle = -1;
  bit level;
  bit watching;

  // Watch the output at falling edges, where it is stable
  always @(negedge env.clk_core) begin
    if (selected && watching) begin
      if (env.pps_out && !level) rise_cycle = env.cycle;
      if (!env.pps_out && level && rise_cycle >= 0) begin
        edges.push_back(rise_cycle);
        widths.push_back(env.cycle - rise_cycle);
      end
      level = env.pps_out;
    end
  end

  task automatic wait_pulses(int count, longint timeout_cycles);
    longint waited = 0;
    while (edges.size() < count && waited < timeout_cycles) begin
      env.core_cycles(100);
      waited += 100;
    end
  endtask

  // Program a pulse time given in slot-time cycles
  task automatic write_time(longint slot_cycles, int width, longint correction);
    longint sample = slot_cycles / CYCLES_PER_SAMPLE;
    int cycle = int'(slot_cycles % CYCLES_PER_SAMPLE);
    env.write("PPS_FIRST_LO", sample[31:0]);
    env.write("PPS_FIRST_HI", 32'(sample[47:32]));
    env.write("PPS_PERIOD", PERIOD);
    env.write("PPS_CORRECTION", 32'(16'(correction)));
    env.write("PPS_CTRL", (1 << env.shift("PPS_CTRL_ENABLE")) | (cycle << env.shift("PPS_CTRL_CYCLE")) | (width <<
                                                                                                         env.shift(
              "PPS_CTRL_WIDTH")));
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic longint low;
    automatic longint high;
    automatic longint expected[$];
    automatic longint interval;
    automatic longint corrections[3];
    automatic longint steered;
    automatic int width;
    automatic int first_cycle;

    env.setup("top_pps", 2_000_000);
    env.power_up();
    if (!HAS_TIMING_PORTS) begin
      env.write("PPS_CTRL", 1 << env.shift("PPS_CTRL_ENABLE"));
      env.read("PPS_CTRL", value);
      env.check(value == 0 && !env.pps_out, "1PPS registers absent in this build");
      env.finish();
    end
    env.write("IRQ_ENABLE", 1 << IRQ_PPS);
    env.samples(100);
    level = env.pps_out;
    watching = 1'b1;
    width = env.random.range(50, 2000);
    first_cycle = env.random.range(0, CYCLES_PER_SAMPLE - 1);
    foreach (corrections[c]) corrections[c] = longint'(env.random.range(-4000, 4000));

    // Enable with the first pulse a little ahead
    env.read_sample(n);
    expected.push_back((n + 3000) * CYCLES_PER_SAMPLE + first_cycle);
    write_time(expected[0], width, corrections[0]);
    for (int k = 1; k < 3; k++) expected.push_back(expected[k-1] + PERIOD * CYCLES_PER_SAMPLE + corrections[0]);
    $display("[%0d] 1PPS from sample %0d cycle %0d, width %0d, corrections %0d %0d %0d", env.cycle, n + 3000,
             first_cycle, width, corrections[0], corrections[1], corrections[2]);
    wait_pulses(1, 200_000);
    env.read_sample(high);
    env.check(edges.size() == 1 && high >= expected[0] / CYCLES_PER_SAMPLE && high <= (expected[0] + width
                  + 200) / CYCLES_PER_SAMPLE + 4, $sformatf("first pulse seen by sample %0d, due at %0d", high, expected[0] / CYCLES_PER_SAMPLE));
    env.read("PPS_LAST_LO", value);
    low = longint'(value);
    env.read("PPS_LAST_HI", value);
    low += longint'(value[15:0]) << 32;
    env.read("PPS_LAST_CYCLE", value);
    env.check(low * CYCLES_PER_SAMPLE + value[4:0] == expected[0], $sformatf(
              "last pulse time %0d cycle %0d", low, value[4:0]));
    env.read("IRQ_STATUS", value);
    env.check(value[IRQ_PPS] && env.irq, $sformatf("PPS interrupt, status %h", value));
    env.write("IRQ_STATUS", 1 << IRQ_PPS);

    // Steer after pulse 1: pulse 3 moved, new correction from it on
    wait_pulses(2, 200_000);
    env.core_cycles(width + 20);
    steered = expected[2] + PERIOD * CYCLES_PER_SAMPLE + corrections[0] + longint'(env.random.range(-3000, 3000));
    write_time(steered, width, corrections[1]);
    env.write("PPS_STEER", 1);
    expected.push_back(steered);
    expected.push_back(expected[3] + PERIOD * CYCLES_PER_SAMPLE + corrections[1]);
    expected.push_back(expected[4] + PERIOD * CYCLES_PER_SAMPLE + corrections[1]);
    $display("[%0d] steered pulse 3 to slot cycle %0d", env.cycle, steered);

    // Steer after pulse 4 with a time in the past: only the correction changes, from pulse 6
    wait_pulses(5, 400_000);
    env.core_cycles(width + 20);
    write_time(expected[0], width, corrections[2]);
    env.write("PPS_STEER", 1);
    for (int k = 6; k < PULSES; k++) expected.push_back(expected[k-1] + PERIOD * CYCLES_PER_SAMPLE + corrections[2]);

    // Every pulse against the schedule, relative to the first one
    wait_pulses(PULSES, 1_200_000);
    env.write("PPS_CTRL", 0);
    env.core_cycles(2 * PERIOD * CYCLES_PER_SAMPLE);
    env.check(edges.size() == PULSES, $sformatf("%0d pulses seen, expected %0d", edges.size(), PULSES));
    foreach (expected[k]) begin
      if (k >= edges.size()) break;
      env.check(edges[k] - edges[0] == expected[k] - expected[0] && widths[k] == width, $sformatf(
                "pulse %0d at %0d cycles after the first, expected %0d, width %0d", k, edges[k] - edges[0],
                expected[k] - expected[0], widths[k]));
    end
    env.read("PPS_COUNT", value);
    env.check(value == PULSES, $sformatf("pulse count %0d", value));
    env.check(!env.pps_out, "output idle after disable");
    env.finish();
  end
end

if (1) begin : top_time_mark
  bit selected = kg_tb_test_pkg::picked("top_time_mark");

  localparam int MARKS = 12;
  localparam longint CORE_PERIOD_PS = 3056;
  localparam int DOUBLE_MARK = 5;

  longint rises[$];

  always @(posedge env.time_mark_in) if (selected) rises.push_back(env.cycle);

  // Raise one mark after a random delay, held high for a random time
  task automatic mark();
    longint delay = longint'(env.random.range(20, 3000)) * CORE_PERIOD_PS + env.random.range(1, 3000);
    longint width = longint'(env.random.range(3, 40)) * CORE_PERIOD_PS + env.random.range(1, 3000);
    env.u_mark.emit(delay, width);
  endtask

  task automatic read_stamp(output longint stamp, output logic [31:0] status);
    logic [31:0] value;
    env.read("TMARK_SAMPLE_LO", value);
    stamp = longint'(value);
    env.read("TMARK_SAMPLE_HI", value);
    stamp += longint'(value[15:0]) << 32;
    env.read("TMARK_STATUS", status);
    stamp = stamp * CYCLES_PER_SAMPLE + status[4:0];
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic logic [31:0] status;
    automatic longint stamp;
    automatic longint first_stamp;
    automatic longint low;
    automatic longint high;
    automatic longint difference;
    automatic int count = 0;
    automatic int pending_shift;
    automatic int overrun_shift;
    automatic int count_shift;

    env.setup("top_time_mark", 2_000_000);
    env.power_up();
    if (!HAS_TIMING_PORTS) begin
      mark();
      env.read("TMARK_STATUS", value);
      env.check(value == 0, "time-mark registers absent in this build");
      env.finish();
    end
    env.write("IRQ_ENABLE", 1 << IRQ_TIME_MARK);
    pending_shift = env.shift("TMARK_STATUS_PENDING");
    overrun_shift = env.shift("TMARK_STATUS_OVERRUN");
    count_shift = env.shift("TMARK_STATUS_COUNT");

    for (int k = 0; k < MARKS; k++) begin
      env.read_sample(low);
      mark();
      count++;
      if (k == DOUBLE_MARK) begin
        mark();
        count++;
      end
      env.core_cycles(10);
      env.read_sample(high);

      // Stamp against the cycle of the rise, relative to the first mark
      read_stamp(stamp, status);
      env.check(status[pending_shift] && status[overrun_shift] == (k == DOUBLE_MARK) && int'(status >> count_shift) ==
                    count, $sformatf("mark %0d: status %h, %0d marks", k, status, count));
      env.check(stamp / CYCLES_PER_SAMPLE >= low && stamp / CYCLES_PER_SAMPLE <= high, $sformatf(
                "mark %0d stamped at sample %0d, between %0d and %0d", k, stamp / CYCLES_PER_SAMPLE, low, high));
      if (k == 0) first_stamp = stamp;
      difference = (stamp - first_stamp) - (rises[rises.size()-1-(k==DOUBLE_MARK)] - rises[0]);
      env.check(difference >= -1 && difference <= 1, $sformatf(
                "mark %0d stamp %0d cycles after the first, rise %0d cycles after it", k, stamp - first_stamp,
                rises[rises.size()-1-(k==DOUBLE_MARK)] - rises[0]));
      env.read("IRQ_STATUS", value);
      env.check(value[IRQ_TIME_MARK] && env.irq, $sformatf("time-mark interrupt, status %h", value));

      // Acknowledge clears pending and overrun
      env.write("TMARK_ACK", 1);
      env.write("IRQ_STATUS", 1 << IRQ_TIME_MARK);
      env.read("TMARK_STATUS", status);
      env.check(!status[pending_shift] && !status[overrun_shift], $sformatf("mark %0d acknowledged, status %h", k,
                                                                            status));
    end
    env.check(rises.size() == count, $sformatf("%0d rises sent, %0d counted", rises.size(), count));
    env.finish();
  end
end
