// Blanking threshold written inside a pulse

if (1) begin : top_blank_boundary
  bit selected = kg_tb_test_pkg::picked("top_blank_boundary");

  localparam longint PULSE_PERIOD = 1000;
  localparam longint PULSE_WIDTH = 60;

  typedef struct {
    longint low;
    longint high;
    longint first;
    bit enable;
    int threshold;
  } change_t;

  change_t changes[$];

  function automatic bit over(longint n, int threshold);
    logic [7:0] raw = env.sent(0, n + env.antenna_offset[0]);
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

  function automatic longint expected_count(longint last);
    longint total = 0;
    for (longint n = 0; n <= last; n++) begin
      int in_force = -1;
      foreach (changes[c]) if (changes[c].first <= n) in_force = c;
      if (in_force >= 0 && changes[in_force].enable && over(n, changes[in_force].threshold)) total++;
    end
    return total;
  endfunction

  // Wait for a given phase of the pulse period on antenna 0
  task automatic wait_phase(longint phase);
    longint n;
    env.read_sample(n);
    env.samples((2 * PULSE_PERIOD + phase - (n + env.antenna_offset[0]) % PULSE_PERIOD) % PULSE_PERIOD);
  endtask

  task automatic change(bit enable, int threshold, string what);
    change_t entry;
    logic [31:0] control;
    env.read("FE_CTRL", control, 0);
    control[env.shift("FE_CTRL_BLANK_ENABLE")] = enable;
    env.read_sample(entry.low);
    if (enable != changes[$].enable) env.write("FE_CTRL", control, 0);
    else env.write("FE_BLANK", threshold, 0);
    env.read_sample(entry.high);
    entry.enable = enable;
    entry.threshold = threshold;
    entry.first = entry.high + 1;
    changes.push_back(entry);
    $display("[%0d] %s: enable %0d threshold %0d written between samples %0d and %0d, pulse phase %0d to %0d", env.cycle,
             what, enable, threshold, entry.low, entry.high, (entry.low + env.antenna_offset[0]) % PULSE_PERIOD,
             (entry.high + env.antenna_offset[0]) % PULSE_PERIOD);
  endtask

  function automatic bit blanked(longint n);
    int in_force = -1;
    foreach (changes[c]) if (changes[c].first <= n) in_force = c;
    return in_force >= 0 && changes[in_force].enable && over(n, changes[in_force].threshold);
  endfunction

  // Read the count and find the first sample that the last change decides
  task automatic check_count(string what, bit resolve);
    longint low;
    longint high;
    longint found[$];
    longint counts[$];
    longint first_k;
    longint last_k;
    logic [31:0] value;
    env.read_sample(low);
    env.read("FE_BLANK_COUNT", value, 0);
    env.read_sample(high);
    first_k = resolve ? changes[$].low - 3 : changes[$].first;
    last_k = resolve ? changes[$].high + 4 : changes[$].first;
    for (longint k = first_k; k <= last_k; k++) begin
      longint total;
      bit hit = 1'b0;
      changes[$].first = k;
      total = expected_count(low - 2);
      for (longint r = low - 1; r <= high + 1; r++) begin
        total += blanked(r);
        hit |= total == longint'(value);
      end
      counts.push_back(total);
      if (hit) found.push_back(k);
    end
    if (found.size() > 0) changes[$].first = found[0];
    env.check(found.size() > 0, $sformatf(
              "%s: count %0d read between samples %0d and %0d, up to %p for a first sample from %0d, write between %0d and %0d, matched at %p",
              what, value, low, high, counts, first_k, changes[$].low, changes[$].high, found));
  endtask

  initial if (selected) begin
    automatic int low_threshold = REAL_IF_INPUT ? 0 : 9;
    automatic int mid_threshold = REAL_IF_INPUT ? 2 : 12;
    automatic int high_threshold = REAL_IF_INPUT ? 3 : 14;
    automatic change_t off = '{low: -1, high: -1, first: 0, enable: 1'b0, threshold: 0};

    env.setup("top_blank_boundary", 3_000_000);
    void'(env.add_satellite(45.0));
    env.generator.noise_enable = 1'b0;
    env.generator.pulse_period = PULSE_PERIOD;
    env.generator.pulse_width = PULSE_WIDTH;
    if (REAL_IF_INPUT) env.generator.pulse_levels = '{1.5};
    else env.generator.pulse_levels = '{11.0 / 6.0, 16.0 / 6.0, 11.0 / 6.0};
    env.power_up();
    env.setup_rings(256);
    env.calibrate(0);
    changes.push_back(off);

    // Enable in a gap
    wait_phase(PULSE_PERIOD / 2);
    env.write("FE_BLANK", mid_threshold, 0);
    change(1'b1, mid_threshold, "enable");
    env.samples(2 * PULSE_PERIOD);
    wait_phase(PULSE_PERIOD / 2);
    check_count("enabled in a gap", 1'b0);

    // Thresholds written a third of the way into a pulse
    wait_phase(PULSE_WIDTH / 3);
    change(1'b1, low_threshold, "lowered in a pulse");
    wait_phase(PULSE_PERIOD / 2);
    check_count("lowered in a pulse", 1'b1);
    wait_phase(PULSE_WIDTH / 3);
    change(1'b1, high_threshold, "raised in a pulse");
    wait_phase(PULSE_PERIOD / 2);
    check_count("raised in a pulse", 1'b1);
    wait_phase(PULSE_WIDTH / 2);
    change(1'b1, low_threshold, "lowered in a pulse");
    wait_phase(PULSE_PERIOD / 2);
    check_count("lowered again in a pulse", 1'b1);
    wait_phase(PULSE_WIDTH / 4);
    change(1'b0, low_threshold, "disabled in a pulse");
    wait_phase(PULSE_PERIOD / 2);
    check_count("disabled in a pulse", 1'b1);
    env.samples(PULSE_PERIOD);
    wait_phase(PULSE_PERIOD / 2);
    check_count("after a whole period disabled", 1'b0);
    env.finish();
  end
end
