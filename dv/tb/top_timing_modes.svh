// Time-mark stamps against the 1PPS edge, and the other 1PPS modes

if (1) begin : top_mark_stamp
  bit selected = kg_tb_test_pkg::picked("top_mark_stamp");

  localparam longint CORE_PERIOD_PS = 3056;
  localparam longint FIRST_RISE_PS = CORE_PERIOD_PS / 2;
  localparam int MARKS = 40;

  longint rise_cycles[$];
  longint pps_cycles[$];
  longint last_clock_ps;
  bit level;
  int phase_errors;

  always @(posedge env.clk_core) last_clock_ps = $time;

  always @(posedge env.time_mark_in) begin
    if (selected) begin
      rise_cycles.push_back(env.cycle);
      if ($time == last_clock_ps) phase_errors++;
    end
  end

  always @(negedge env.clk_core) begin
    if (selected) begin
      if (env.pps_out && !level) pps_cycles.push_back(env.cycle);
      level = env.pps_out;
    end
  end

  // Raise a mark a whole number of cycles ahead, at a set offset after that cycle's rising clock edge
  task automatic mark_at(longint delay_cycles, longint offset_ps, longint width_ps);
    longint now = $time;
    longint edge_ps = now - ((now - FIRST_RISE_PS) % CORE_PERIOD_PS);
    env.u_mark.emit(edge_ps + delay_cycles * CORE_PERIOD_PS + offset_ps - now, width_ps);
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic logic [31:0] status;
    automatic longint n;
    automatic longint first;
    automatic longint anchor;
    automatic longint stamp;
    automatic longint expected;
    automatic longint offset_ps;
    automatic int first_cycle;
    automatic int waited = 0;
    automatic int histogram[2];

    env.setup("top_mark_stamp", 3_000_000);
    env.power_up();
    if (!HAS_TIMING_PORTS) begin
      env.check(1'b1, "no timing unit in this build");
      env.finish();
    end
    env.write("IRQ_ENABLE", 1 << IRQ_TIME_MARK);
    env.samples(50);
    env.check(pps_cycles.size() == 0 || env.pps_out === 1'b0, "output low after reset");

    // Anchor slot time to testbench cycles with a single pulse
    env.read_sample(n);
    first_cycle = env.random.range(0, CYCLES_PER_SAMPLE - 1);
    first = (n + 200) * CYCLES_PER_SAMPLE + first_cycle;
    env.write("PPS_FIRST_LO", 32'(first / CYCLES_PER_SAMPLE));
    env.write("PPS_FIRST_HI", 32'((first / CYCLES_PER_SAMPLE) >> 32));
    env.write("PPS_PERIOD", 0);
    env.write("PPS_CORRECTION", 0);
    pps_cycles.delete();
    env.write("PPS_CTRL", (1 << env.shift("PPS_CTRL_ENABLE")) | (first_cycle << env.shift("PPS_CTRL_CYCLE")) |
                              (10 << env.shift("PPS_CTRL_WIDTH")));
    while (pps_cycles.size() == 0 && waited < 20_000) begin
      env.core_cycles(10);
      waited += 10;
    end
    env.check(pps_cycles.size() == 1 && waited > 150 * CYCLES_PER_SAMPLE, $sformatf("anchor pulse seen after %0d cycles",
                                                                                    waited));
    if (pps_cycles.size() == 0) env.finish();
    anchor = first - (pps_cycles[0] - 1);
    $display("[%0d] slot time %0d is testbench cycle %0d", env.cycle, first, pps_cycles[0] - 1);

    // Stamp every mark against the slot time of the cycle it rose in
    for (int k = 0; k < MARKS; k++) begin
      offset_ps = env.random.chance(0.5) ? env.random.range(100, 1400) : env.random.range(1650, 2950);
      mark_at(env.random.range(3, 500), offset_ps, longint'(env.random.range(3, 40)) * CORE_PERIOD_PS + 777);
      env.core_cycles(8);
      env.read("TMARK_SAMPLE_LO", value);
      stamp = longint'(value);
      env.read("TMARK_SAMPLE_HI", value);
      stamp += longint'(value[15:0]) << 32;
      env.read("TMARK_STATUS", status);
      stamp = stamp * CYCLES_PER_SAMPLE + status[4:0];
      expected = anchor + rise_cycles[k];
      if (stamp - expected >= 0 && stamp - expected <= 1) histogram[stamp-expected]++;
      env.check(status[4:0] < CYCLES_PER_SAMPLE && (stamp == expected || stamp == expected + 1), $sformatf(
                "mark %0d %0d ps into its cycle: stamp %0d (sample %0d cycle %0d), rise in slot cycle %0d, difference %0d",
                k, offset_ps, stamp, stamp / CYCLES_PER_SAMPLE, status[4:0], expected, stamp - expected));
      env.check(status[env.shift("TMARK_STATUS_PENDING")] && !status[env.shift("TMARK_STATUS_OVERRUN")] &&
                    int'(status >> env.shift("TMARK_STATUS_COUNT")) == k + 1, $sformatf("mark %0d status %h", k,
                                                                                       status));
      env.read("IRQ_STATUS", value);
      env.check(value[IRQ_TIME_MARK] && env.irq, $sformatf("mark %0d interrupt, status %h", k, value));
      env.write("TMARK_ACK", 1);
      env.write("IRQ_STATUS", 1 << IRQ_TIME_MARK);
    end
    $display("[%0d] stamps at the rise cycle %0d, one later %0d", env.cycle, histogram[0], histogram[1]);

    // Send a train of the shortest marks the input must resolve
    mark_at(5, 600, 2 * CORE_PERIOD_PS + 50);
    for (int k = 1; k < 8; k++) env.u_mark.emit(2 * CORE_PERIOD_PS + 50, 2 * CORE_PERIOD_PS + 50);
    env.core_cycles(8);
    env.read("TMARK_SAMPLE_LO", value);
    stamp = longint'(value);
    env.read("TMARK_SAMPLE_HI", value);
    stamp += longint'(value[15:0]) << 32;
    env.read("TMARK_STATUS", status);
    stamp = stamp * CYCLES_PER_SAMPLE + status[4:0];
    expected = anchor + rise_cycles[MARKS];
    env.check(rise_cycles.size() == MARKS + 8 && (stamp == expected || stamp == expected + 1) &&
                  status[env.shift("TMARK_STATUS_PENDING")] && status[env.shift("TMARK_STATUS_OVERRUN")] &&
                  int'(status >> env.shift("TMARK_STATUS_COUNT")) == MARKS + 8, $sformatf(
              "train of 8 marks 2 cycles apart: stamp %0d, first rise in slot cycle %0d, status %h", stamp, expected,
              status));
    env.write("TMARK_ACK", 1);
    env.read("TMARK_STATUS", status);
    env.check(!status[env.shift("TMARK_STATUS_PENDING")] && !status[env.shift("TMARK_STATUS_OVERRUN")], $sformatf(
              "train acknowledged, status %h", status));
    env.check(phase_errors == 0, $sformatf("%0d marks rose on a clock edge", phase_errors));
    env.finish();
  end
end

if (1) begin : top_pps_modes
  bit selected = kg_tb_test_pkg::picked("top_pps_modes");

  localparam longint PERIOD = 300;

  longint change_cycles[$];
  bit change_levels[$];
  bit level;

  always @(negedge env.clk_core) begin
    if (selected) begin
      if (env.pps_out !== level) begin
        change_cycles.push_back(env.cycle);
        change_levels.push_back(env.pps_out);
      end
      level = env.pps_out;
    end
  end

  task automatic schedule(longint time_cycles, longint correction, int width, bit polarity, bit enable);
    env.write("PPS_FIRST_LO", 32'(time_cycles / CYCLES_PER_SAMPLE));
    env.write("PPS_FIRST_HI", 32'((time_cycles / CYCLES_PER_SAMPLE) >> 32));
    env.write("PPS_PERIOD", PERIOD);
    env.write("PPS_CORRECTION", 32'(16'(correction)));
    env.write("PPS_CTRL", (enable << env.shift("PPS_CTRL_ENABLE")) | (polarity << env.shift("PPS_CTRL_POLARITY")) |
                              (int'(time_cycles % CYCLES_PER_SAMPLE) << env.shift("PPS_CTRL_CYCLE")) |
                              (width << env.shift("PPS_CTRL_WIDTH")));
  endtask

  // Pulses as pairs of changes, checked against the expected times relative to the first
  task automatic check_pulses(string what, longint expected[$], int width, bit polarity);
    bit ok = change_cycles.size() == 2 * expected.size();
    for (int k = 0; ok && k < expected.size(); k++) begin
      ok &= change_levels[2*k] == !polarity && change_levels[2*k+1] == polarity;
      ok &= change_cycles[2*k+1] - change_cycles[2*k] == width;
      ok &= change_cycles[2*k] - change_cycles[0] == expected[k] - expected[0];
    end
    if (!ok) begin
      foreach (change_cycles[c]) $display("  change %0d to %0d at %0d", c, change_levels[c], change_cycles[c]);
      foreach (expected[k]) $display("  pulse %0d due %0d after the first", k, expected[k] - expected[0]);
    end
    env.check(ok, $sformatf("%s: %0d changes for %0d pulses of width %0d", what, change_cycles.size(),
                            expected.size(), width));
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic logic [31:0] count_before;
    automatic longint n;
    automatic longint expected[$];
    automatic longint correction;
    automatic longint steered;
    automatic int width;

    env.setup("top_pps_modes", 3_000_000);
    env.power_up();
    if (!HAS_TIMING_PORTS) begin
      env.check(1'b1, "no timing unit in this build");
      env.finish();
    end
    env.samples(20);
    level = env.pps_out;

    // Idle high while disabled
    env.write("PPS_CTRL", 1 << env.shift("PPS_CTRL_POLARITY"));
    env.core_cycles(10);
    env.check(env.pps_out === 1'b1, "idle level high with polarity 1 while disabled");
    change_cycles.delete();
    change_levels.delete();

    // Low pulses on a high idle level
    width = env.random.range(20, 400);
    correction = env.random.range(-500, 500);
    env.read_sample(n);
    expected.push_back((n + 100) * CYCLES_PER_SAMPLE + env.random.range(0, CYCLES_PER_SAMPLE - 1));
    for (int k = 1; k < 4; k++) expected.push_back(expected[k-1] + PERIOD * CYCLES_PER_SAMPLE + correction);
    schedule(expected[0], correction, width, 1'b1, 1'b1);
    env.samples(100 + 3 * PERIOD + 150);
    schedule(expected[0], correction, width, 1'b1, 1'b0);
    env.samples(2 * PERIOD);
    check_pulses("polarity 1", expected, width, 1'b1);
    env.check(env.pps_out === 1'b1, "idle high again after disable");

    // No output edge at width 0, while the count goes on
    env.write("PPS_CTRL", 0);
    env.core_cycles(10);
    change_cycles.delete();
    change_levels.delete();
    env.read("PPS_COUNT", count_before);
    env.write("IRQ_STATUS", 1 << IRQ_PPS);
    env.write("IRQ_ENABLE", 1 << IRQ_PPS);
    env.read_sample(n);
    schedule((n + 50) * CYCLES_PER_SAMPLE + 3, 0, 0, 1'b0, 1'b1);
    env.samples(50 + 2 * PERIOD + 150);
    schedule((n + 50) * CYCLES_PER_SAMPLE + 3, 0, 0, 1'b0, 1'b0);
    env.read("PPS_COUNT", value);
    env.check(value - count_before == 3 && change_cycles.size() == 0 && env.pps_out === 1'b0, $sformatf(
              "width 0: count %0d to %0d, %0d output changes", count_before, value, change_cycles.size()));
    env.read("IRQ_STATUS", value);
    env.check(value[IRQ_PPS] && env.irq, $sformatf("interrupt from width-0 pulses, status %h", value));
    env.write("IRQ_STATUS", 1 << IRQ_PPS);

    // Steer written while a pulse is high, taken at that pulse's end
    expected.delete();
    change_cycles.delete();
    change_levels.delete();
    width = 1500;
    correction = env.random.range(-500, 500);
    env.read_sample(n);
    expected.push_back((n + 100) * CYCLES_PER_SAMPLE + 7);
    expected.push_back(expected[0] + PERIOD * CYCLES_PER_SAMPLE + correction);
    schedule(expected[0], correction, width, 1'b0, 1'b1);
    while (change_cycles.size() < 3) env.core_cycles(1);
    steered = ((expected[1] + PERIOD * CYCLES_PER_SAMPLE + correction) / CYCLES_PER_SAMPLE + env.random.range(-40, 40)) *
        CYCLES_PER_SAMPLE + 7;
    correction = env.random.range(-500, 500);
    env.write("PPS_FIRST_LO", 32'(steered / CYCLES_PER_SAMPLE));
    env.write("PPS_FIRST_HI", 32'((steered / CYCLES_PER_SAMPLE) >> 32));
    env.write("PPS_CORRECTION", 32'(16'(correction)));
    env.write("PPS_STEER", 1);
    env.check(env.pps_out === 1'b1 && change_cycles.size() == 3, "steer written during pulse 1");
    expected.push_back(steered);
    expected.push_back(steered + PERIOD * CYCLES_PER_SAMPLE + correction);
    expected.push_back(expected[3] + PERIOD * CYCLES_PER_SAMPLE + correction);
    env.samples(3 * PERIOD + PERIOD / 2);
    env.write("PPS_CTRL", 0);
    env.samples(2 * PERIOD);
    check_pulses("steer during a pulse", expected, width, 1'b0);

    // Upper sample bits of the first time, which only a far time shows
    change_cycles.delete();
    change_levels.delete();
    env.read("PPS_COUNT", count_before);
    env.read_sample(n);
    schedule((n + 100 + (64'd1 << 32)) * CYCLES_PER_SAMPLE + 5, 0, 50, 1'b0, 1'b1);
    env.samples(100 + 2 * PERIOD);
    env.read("PPS_COUNT", value);
    env.check(change_cycles.size() == 0 && value == count_before, $sformatf(
              "first pulse 2^32 samples ahead: %0d output changes, count %0d to %0d", change_cycles.size(),
              count_before, value));

    // Steer to a time 2^32 samples ahead, after which no pulse is due
    env.write("PPS_CTRL", 0);
    env.read_sample(n);
    schedule((n + 100) * CYCLES_PER_SAMPLE + 5, 0, 50, 1'b0, 1'b1);
    while (change_cycles.size() < 2) env.core_cycles(1);
    env.read_sample(n);
    env.write("PPS_FIRST_LO", 32'(n + PERIOD + 150));
    env.write("PPS_FIRST_HI", 32'((n + PERIOD + 150 + (64'd1 << 32)) >> 32));
    env.write("PPS_STEER", 1);
    env.samples(4 * PERIOD);
    env.write("PPS_CTRL", 0);
    env.read("PPS_COUNT", value);
    env.check(change_cycles.size() == 4 && value - count_before == 2, $sformatf(
              "steer 2^32 samples ahead: %0d output changes for 2 pulses, count %0d to %0d", change_cycles.size(),
              count_before, value));
    env.finish();
  end
end
