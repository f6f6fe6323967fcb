// Zero pushed against the bound |z0| <= 1

if (1) begin : fe_notch_bound
  bit selected = kg_tb_test_pkg::picked("fe_notch_bound");

  function automatic void check_bound(input string what);
    for (int a = 0; a < NA; a++) begin
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        longint model_z2;
        model_z2 = models[a].notch.z_magnitude2(unit);
        check(status_z2(a, unit) <= (longint'(1) << 28) && model_z2 <= (longint'(1) << 28),
              $sformatf("%s: antenna %0d unit %0d |z|^2 %0d, model %0d", what, a, unit, status_z2(a, unit), model_z2));
      end
      $display("fe_notch_bound: %s: %s", what, notch_summary(a));
    end
  endfunction

  initial if (selected) begin
    notch_cfg_t cfg;
    longint     refused_before;
    longint     pulled_before;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 3.0 : 30.0, REAL_IF_INPUT ? 0.3 : 1.0);
    cfg = notch_default_cfg();
    cfg.unit[0] = notch_unit(NOTCH_FORCED, 8, 0);
    cfg.unit[1] = notch_unit(NOTCH_FORCED, 3, 0);
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
    $display("fe_notch_bound: full-scale CW, forced, step shift 0");
    start();
    wait_slots(4000);
    check_bound("step shift 0");
    $display("fe_notch_bound: %0d updates refused by the bound, %0d of them pulled the zero in", notch_refused(),
             notch_pulled_in());
    check(notch_refused() > 0, "the bound never refused an update");
    check(notch_pulled_in() > 0, "no refused update pulled the zero in");

    // Start from zeros on the unit circle
    refused_before = notch_refused();
    pulled_before = notch_pulled_in();
    cfg.unit[0] = notch_unit(NOTCH_FIXED, 8, 0);
    cfg.unit[0].fixed_z = zero_of(16384, 0);
    cfg.unit[1] = notch_unit(NOTCH_FIXED, 8, 0);
    cfg.unit[1].fixed_z = zero_of(0, -16384);
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(300);
    check_bound("fixed on the circle");
    cfg.unit[0].mode = NOTCH_FORCED;
    cfg.unit[1].mode = NOTCH_AUTO;
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(3000);
    check_bound("adapting from the circle");

    // Just outside the circle is taken as zero
    cfg.unit[0] = notch_unit(NOTCH_FIXED, 8, 0);
    cfg.unit[0].fixed_z = zero_of(16384, 1);
    cfg.unit[1] = notch_unit(NOTCH_FIXED, 8, 0);
    cfg.unit[1].fixed_z = zero_of(-11585, -11585);
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(50);
    check_bound("fixed just outside and just inside");
    for (int a = 0; a < NA; a++) begin
      check(status_z2(a, 0) == 0, $sformatf("antenna %0d: (16384, 1) not taken as zero", a));
      check(status_z2(a, 1) == 2 * 11585 * 11585, $sformatf("antenna %0d: (-11585, -11585) not taken", a));
    end

    // Every a and step shift against the bound
    for (int round = 0; round < 8; round++) begin
      cfg.unit[0] = notch_unit(NOTCH_FORCED, 3 + round % 6, round % 3);
      cfg.unit[1] = notch_unit(round % 2 == 0 ? NOTCH_FORCED : NOTCH_AUTO, 8 - round % 6, 1);
      cfg.unit[1].hold = 16'd1;
      for (int a = 0; a < NA; a++) change_notch(a, cfg);
      wait_slots(800);
      check_bound($sformatf("round %0d", round));
    end
    $display("fe_notch_bound: %0d updates refused by the bound after the fixed start, %0d of them pulled the zero in",
             notch_refused() - refused_before, notch_pulled_in() - pulled_before);
    check(notch_pulled_in() > pulled_before, "no refused update pulled the zero in after the fixed start");

    // Check that a lite leader kept its zero when pulling it in would leave the half-plane
    if (REAL_IF_INPUT) check(notch_refused() > notch_pulled_in(), "every refused update pulled a lite leader in");
    finish("fe_notch_bound");
  end
end
