// Notch modes and settings changed while samples flow

if (1) begin : fe_notch_modes
  bit selected = kg_tb_test_pkg::picked("fe_notch_modes");

  task automatic run_phase(input string what, input notch_cfg_t cfg, input int count);
    $display("fe_notch_modes: %s", what);
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(count);
    for (int a = 0; a < NA; a++) $display("fe_notch_modes:   %s", notch_summary(a));
  endtask

  initial if (selected) begin
    notch_cfg_t cfg;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 1.2 : 9.0, REAL_IF_INPUT ? 1.0 : 4.0);
    start();
    wait_slots(100);

    cfg = notch_default_cfg();
    cfg.unit[0] = notch_unit(NOTCH_FORCED, 6, 8);
    run_phase("unit 0 forced", cfg, 1500);
    for (int a = 0; a < NA; a++) check(status_z2(a, 0) > (longint'(1) << 26), $sformatf(
          "antenna %0d: forced unit 0 did not find the CW, %s", a, notch_summary(a)));

    cfg.unit[1] = notch_unit(NOTCH_AUTO, 5, 9, 64);
    run_phase("unit 1 auto behind a notching unit 0", cfg, 1000);

    cfg.unit[0] = notch_unit(NOTCH_AUTO, 6, 10, 100);
    cfg.unit[0].on_threshold = 16'd20000;
    cfg.unit[0].off_threshold = 16'd10000;
    run_phase("both auto", cfg, 1500);

    cfg.unit[0].a = 4'd2;
    cfg.unit[1].a = 4'd15;
    run_phase("a below and above its range", cfg, 600);

    cfg.unit[0].step_shift = 4'd0;
    cfg.unit[1].step_shift = 4'd15;
    run_phase("step shift 0 and 15", cfg, 600);

    // Fixed zeros inside the disk, on its edge and outside it
    cfg.unit[0] = notch_unit(NOTCH_FIXED, 7);
    cfg.unit[0].fixed_z = zero_of(9000, -7000);
    cfg.unit[1] = notch_unit(NOTCH_FIXED, 3);
    cfg.unit[1].fixed_z = zero_of(0, 16384);
    run_phase("fixed inside and on the unit circle", cfg, 500);
    for (int a = 0; a < NA; a++) begin
      check($signed(notch_status[a].unit[0].z.i) == 9000 && $signed(notch_status[a].unit[0].z.q) == -7000,
            $sformatf("antenna %0d: fixed z not taken, %s", a, notch_summary(a)));
    end

    cfg.unit[0].fixed_z = zero_of(12000, 12000);
    cfg.unit[1].fixed_z = zero_of(-32768, 32767);
    run_phase("fixed outside the unit disk", cfg, 400);
    for (int a = 0; a < NA; a++) begin
      check(status_z2(a, 0) == 0 && status_z2(a, 1) == 0, $sformatf(
            "antenna %0d: a fixed z outside the disk not taken as zero, %s", a, notch_summary(a)));
    end

    // Leave fixed for auto and forced from the host's zero
    cfg.unit[0].fixed_z = zero_of(-5000, 11000);
    run_phase("fixed at a new zero", cfg, 200);
    cfg.unit[0].mode = NOTCH_FORCED;
    cfg.unit[1].mode = NOTCH_AUTO;
    run_phase("fixed to forced and auto", cfg, 800);

    // Gain override and level
    cfg.gain_override = 1'b1;
    cfg.gain_value = 8'd90;
    run_phase("gain override 90", cfg, 400);
    cfg.gain_override = 1'b0;
    cfg.level = REAL_IF_INPUT ? 8'd40 : 8'd20;
    run_phase("another level", cfg, 400);

    // Quick changes at consecutive slot starts
    $display("fe_notch_modes: a mode change at every slot start");
    for (int round = 0; round < 40; round++) begin
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        cfg.unit[unit].mode = notch_mode_e'(rng.below(4));
        cfg.unit[unit].a = NOTCH_A_W'(rng.below(16));
        cfg.unit[unit].hold = NOTCH_HOLD_W'(rng.below(3));
        cfg.unit[unit].fixed_z = zero_of(int'(rng.below(20000)) - 10000, int'(rng.below(20000)) - 10000);
      end
      cfg.settle = 32'(rng.below(5));
      for (int a = 0; a < NA; a++) change_notch(a, cfg);
      wait_slots(1 + rng.below(3));
    end

    cfg = notch_default_cfg();
    run_phase("every unit off", cfg, 300);
    for (int a = 0; a < NA; a++) begin
      check(!notch_status[a].unit[0].notching && !notch_status[a].unit[1].notching &&
              status_z2(a, 0) == (REST_I >>> 8) * (REST_I >>> 8),
            $sformatf("antenna %0d: off does not clear the unit, %s", a, notch_summary(a)));
    end
    $display("fe_notch_modes: %0d slots, %0d events matched", slots.size(), events_matched);
    finish("fe_notch_modes");
  end
end
