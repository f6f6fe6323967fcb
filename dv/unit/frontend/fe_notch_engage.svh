// Engage on a CW, disengage after it goes, events and the notch flag

if (1) begin : fe_notch_engage
  bit selected = kg_tb_test_pkg::picked("fe_notch_engage");

  localparam int HOLD = 300;
  localparam int SETTLE = 700;

  longint last_on_n  [NA];
  longint flag_fall_n[NA];
  bit     follow_check;
  bit     unit_on    [NA][NOTCH_UNITS];
  longint leader_off_n[NA];
  int     follower_offs;

  // Check on the bus that unit 1 notches only while unit 0 does and stops in the same sample
  always @(posedge clk) begin
    if (selected && rst_n && follow_check && notch_bus.valid && notch_ready) begin
      int     a;
      int     unit;
      longint n;
      a = int'(notch_bus.event_data.antenna);
      unit = int'(notch_bus.event_data.unit);
      n = longint'(notch_bus.event_data.sample_n);
      if (leader_off_n[a] >= 0) begin
        check(unit == 1 && !notch_bus.event_data.notching && n == leader_off_n[a],
              $sformatf("antenna %0d: unit 0 stopped at n %0d with unit 1 on, next event unit %0d %s at n %0d", a,
                        leader_off_n[a], unit, notch_bus.event_data.notching ? "on" : "off", n));
        leader_off_n[a] = -1;
        follower_offs++;
      end
      if (unit == 1 && notch_bus.event_data.notching) begin
        check(unit_on[a][0], $sformatf("antenna %0d: unit 1 started at n %0d while unit 0 was off", a, n));
      end
      if (unit == 0 && !notch_bus.event_data.notching && unit_on[a][1]) leader_off_n[a] = n;
      unit_on[a][unit] = notch_bus.event_data.notching;
    end
  end

  // Track the last notched slot and the slot where the flag falls
  always @(posedge clk) begin
    if (selected && rst_n && slot.slot_start) begin
      for (int a = 0; a < NA; a++) begin
        bit notched;
        notched = 1'b0;
        for (int unit = 0; unit < NOTCH_UNITS; unit++) notched |= notch_status[a].unit[unit].notching;
        if (notched) begin
          last_on_n[a] = longint'(slot.sample_n);
          flag_fall_n[a] = -1;
        end
        if (!slot.notch_flag[a] && flag_fall_n[a] < 0 && last_on_n[a] >= 0) flag_fall_n[a] = longint'(slot.sample_n);
      end
    end
  end

  initial if (selected) begin
    notch_cfg_t cfg;
    longint     events_before;
    longint     engaged_at[NA];
    #1;
    for (int a = 0; a < NA; a++) begin
      last_on_n[a] = -1;
      flag_fall_n[a] = -1;
      leader_off_n[a] = -1;
      for (int unit = 0; unit < NOTCH_UNITS; unit++) unit_on[a][unit] = 1'b0;
    end
    follower_offs = 0;
    follow_check = 1'b1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 1.5 : 10.0, REAL_IF_INPUT ? 1.0 : 4.0);
    cfg = notch_default_cfg();

    // Use a small a and step shift, so that the zero falls back within a few thousand samples of noise
    cfg.unit[0] = notch_unit(NOTCH_AUTO, 5, 8, HOLD);
    cfg.unit[1] = notch_unit(NOTCH_AUTO, 5, 8, HOLD);

    // Let unit 1 engage on the residual behind unit 0 and never let go by itself, so that only the
    // release of unit 0 can stop it
    cfg.unit[1].on_threshold = 16'd1024;
    cfg.unit[1].off_threshold = 16'd0;
    cfg.settle = 32'(SETTLE);
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
    $display("fe_notch_engage: CW into both units in auto, hold %0d, unit 0 off-threshold %0d", HOLD,
             cfg.unit[0].off_threshold);
    start();

    // Engage on the CW
    for (int a = 0; a < NA; a++) engaged_at[a] = -1;
    for (int count = 0; count < 12000; count++) begin
      wait_slots(1);
      for (int a = 0; a < NA; a++) begin
        if (engaged_at[a] < 0 && notch_status[a].unit[0].notching) engaged_at[a] = slots[$].n;
      end
    end
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_engage: %s, engaged at n %0d", notch_summary(a), engaged_at[a]);
      check(engaged_at[a] > 0, $sformatf("antenna %0d: unit 0 never engaged on the CW", a));
      check(notch_status[a].unit[0].engage_count != 0, $sformatf("antenna %0d: engage_count still 0", a));
      check(notch_status[a].unit[1].notching, $sformatf("antenna %0d: unit 1 not engaged behind unit 0", a));
    end
    check(events_matched > 0, "no notch event seen");

    // Take the CW away, then every unit disengages and unit 1 stops with unit 0
    $display("fe_notch_engage: CW removed");
    for (int a = 0; a < NA; a++) tone_amp[a] = 0.0;
    wait_slots(30000);
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_engage: %s", notch_summary(a));
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        check(!notch_status[a].unit[unit].notching,
              $sformatf("antenna %0d unit %0d: still notching 30000 samples after the CW went", a, unit));
      end
      check(leader_off_n[a] < 0, $sformatf("antenna %0d: unit 1 kept notching after unit 0 stopped at n %0d", a,
                                           leader_off_n[a]));
    end
    $display("fe_notch_engage: unit 1 stopped with unit 0 %0d times", follower_offs);
    check(follower_offs >= NA, $sformatf("unit 1 stopped with unit 0 only %0d times", follower_offs));

    // Check that the flag falls settle samples after the last notched one
    wait_slots(SETTLE + 200);
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_engage: antenna %0d last notched n %0d, flag fell at n %0d", a, last_on_n[a], flag_fall_n[a]);
      check(flag_fall_n[a] == last_on_n[a] + SETTLE + 1,
            $sformatf("antenna %0d: flag fell at n %0d, last notched n %0d with settle %0d", a, flag_fall_n[a],
                      last_on_n[a], SETTLE));
    end
    follow_check = 1'b0;

    // Stall the event bus while modes toggle, so that the queue fills and drops
    $display("fe_notch_engage: event bus stalled through %0d toggles", 3 * NOTCH_UNITS * NA);
    check_events_drained();
    events_before = events_matched;
    @(posedge clk);
    #1;
    notch_ready = 1'b0;
    for (int round = 0; round < 3; round++) begin
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        cfg.unit[unit].mode = round % 2 == 0 ? NOTCH_FORCED : NOTCH_OFF;
      end
      for (int a = 0; a < NA; a++) change_notch(a, cfg);
      wait_slots(10);
    end
    wait_slots(20);
    @(posedge clk);
    #1;
    notch_ready = 1'b1;
    wait_slots(20);
    $display("fe_notch_engage: %0d events after the stall, %0d dropped", events_matched - events_before, drops_seen);
    check(drops_seen > 0, "no event dropped at a full queue");
    check(events_matched - events_before == EVENT_DEPTH, $sformatf("%0d events came through the stall, queue of %0d",
                                                                   events_matched - events_before, EVENT_DEPTH));
    finish("fe_notch_engage");
  end
end
