// Pulse blanking thresholds changed in mid-run

if (1) begin : top_blanking
  bit selected = kg_tb_test_pkg::picked("top_blanking");

  localparam longint PULSE_PERIOD = 1000;
  localparam longint PULSE_WIDTH = 40;
  localparam int PERIODS_PER_STEP = 6;

  typedef struct {
    longint low;
    longint high;
    bit enable;
    int threshold;
  } blank_setting_t;

  blank_setting_t settings[2][$];
  longint counted_from[2];

  // Level of each rail that the blanker compares, from the sample that was sent
  function automatic bit over(int antenna, longint n, int threshold);
    logic [7:0] raw = env.sent(antenna, n + env.antenna_offset[antenna]);
    int level_i;
    int level_q;
    if (REAL_IF_INPUT) begin
      level_i = raw[0] ? 3 : 1;
      level_q = 0;
    end else begin
      level_i = 2 * int'($signed(raw[7:4])) + 1;
      level_q = 2 * int'($signed(raw[3:0])) + 1;
    end
    if (level_i < 0) level_i = -level_i;
    if (level_q < 0) level_q = -level_q;
    return level_i > threshold || level_q > threshold;
  endfunction

  // Whether sample n is blanked under the setting surely in force, or under either possible one
  function automatic void blanked(int antenna, longint n, output bit surely, output bit maybe);
    bit under[$];
    int last = -1;
    for (int i = 0; i < settings[antenna].size(); i++) if (settings[antenna][i].low < n) last = i;
    if (last < 0) begin
      surely = 1'b0;
      maybe  = 1'b0;
      return;
    end
    under.push_back(settings[antenna][last].enable && over(antenna, n, settings[antenna][last].threshold));
    if (n <= settings[antenna][last].high + 1 && last > 0) begin
      under.push_back(settings[antenna][last-1].enable && over(antenna, n, settings[antenna][last-1].threshold));
    end
    surely = 1'b1;
    maybe  = 1'b0;
    foreach (under[u]) begin
      surely &= under[u];
      maybe  |= under[u];
    end
  endfunction

  // Range of the count for a read made between two sample readings
  function automatic void count_range(int antenna, longint read_low, longint read_high, output longint least,
                                      output longint most);
    least = 0;
    most  = 0;
    for (longint n = counted_from[antenna]; n <= read_high + 1; n++) begin
      bit surely;
      bit maybe;
      blanked(antenna, n, surely, maybe);
      if (surely && n < read_low - 1) least++;
      if (maybe) most++;
    end
  endfunction

  // Wait for the middle of a gap between pulses on antenna 0
  task automatic wait_gap();
    longint n;
    longint phase;
    env.read_sample(n);
    phase = (n + env.antenna_offset[0]) % PULSE_PERIOD;
    env.samples((PULSE_PERIOD + PULSE_PERIOD / 2 - phase) % PULSE_PERIOD);
  endtask

  task automatic set_blanking(int antenna, bit enable, int threshold);
    blank_setting_t setting;
    logic [31:0] control;
    env.read_sample(setting.low);
    env.write("FE_BLANK", threshold, antenna);
    env.read("FE_CTRL", control, antenna);
    control[env.shift("FE_CTRL_BLANK_ENABLE")] = enable;
    env.write("FE_CTRL", control, antenna);
    env.read_sample(setting.high);
    setting.enable = enable;
    setting.threshold = threshold;
    settings[antenna].push_back(setting);
    $display("[%0d] antenna %0d blanking %0d threshold %0d from sample %0d to %0d", env.cycle, antenna, enable,
             threshold, setting.low, setting.high);
  endtask

  task automatic check_count(int antenna, string what);
    longint low;
    longint high;
    longint least;
    longint most;
    logic [31:0] value;
    env.read_sample(low);
    env.read("FE_BLANK_COUNT", value, antenna);
    env.read_sample(high);
    count_range(antenna, low, high, least, most);
    env.check(longint'(value) >= least && longint'(value) <= most, $sformatf(
              "antenna %0d blank count %0d %s, expected %0d to %0d", antenna, value, what, least, most));
  endtask

  initial if (selected) begin
    automatic int low_threshold = REAL_IF_INPUT ? 0 : 9;
    automatic int mid_threshold = REAL_IF_INPUT ? 2 : 12;
    automatic int high_threshold = REAL_IF_INPUT ? 3 : 14;
    automatic blank_setting_t off = '{low: -1, high: -1, enable: 1'b0, threshold: 0};

    env.setup("top_blanking", 2_000_000);
    void'(env.add_satellite(45.0));
    env.generator.noise_enable = 1'b0;
    env.generator.pulse_period = PULSE_PERIOD;
    env.generator.pulse_width = PULSE_WIDTH;
    if (REAL_IF_INPUT) env.generator.pulse_levels = '{1.5};
    else env.generator.pulse_levels = '{11.0 / 6.0, 16.0 / 6.0, 11.0 / 6.0};
    env.power_up();
    env.setup_rings(256);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      env.calibrate(a);
      settings[a].push_back(off);
      counted_from[a] = 0;
    end
    wait_gap();
    check_count(0, "before blanking");

    // Antenna 1 keeps one threshold throughout
    if (NUM_ANTENNAS > 1) set_blanking(1, 1'b1, high_threshold);

    // Middle threshold, then lowered, then raised
    set_blanking(0, 1'b1, mid_threshold);
    env.samples(PERIODS_PER_STEP * PULSE_PERIOD);
    wait_gap();
    check_count(0, "at the middle threshold");
    set_blanking(0, 1'b1, low_threshold);
    env.samples(PERIODS_PER_STEP * PULSE_PERIOD);
    wait_gap();
    check_count(0, "after lowering the threshold");
    set_blanking(0, 1'b1, high_threshold);
    env.samples(PERIODS_PER_STEP * PULSE_PERIOD);
    wait_gap();
    check_count(0, "after raising the threshold");

    // Disabled blanking leaves the count alone
    set_blanking(0, 1'b0, low_threshold);
    env.samples(PERIODS_PER_STEP * PULSE_PERIOD);
    wait_gap();
    check_count(0, "with blanking disabled");
    if (NUM_ANTENNAS > 1) check_count(1, "at its fixed threshold");
    env.finish();
  end
end
