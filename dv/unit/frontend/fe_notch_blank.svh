// Blanked bursts and absent antenna 1 samples through the notch

if (1) begin : fe_notch_blank
  bit selected = kg_tb_test_pkg::picked("fe_notch_blank");

  task automatic freeze_check(input string what, input int antenna, input int count);
    notch_z_t first[NOTCH_UNITS];
    bit       moved;
    wait_slots(4);
    for (int unit = 0; unit < NOTCH_UNITS; unit++) first[unit] = notch_status[antenna].unit[unit].z;
    moved = 1'b0;
    for (int index = 0; index < count; index++) begin
      wait_slots(1);
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        if (notch_status[antenna].unit[unit].z != first[unit]) moved = 1'b1;
      end
      check(slot.sample[antenna] == '0, $sformatf("%s: antenna %0d sample (%0d, %0d) while held", what, antenna,
                                                  slot.sample[antenna].i, slot.sample[antenna].q));
    end
    check(!moved, $sformatf("%s: antenna %0d zero moved while every sample was held", what, antenna));
    $display("fe_notch_blank: %s held %0d slots, %s", what, count, notch_summary(antenna));
  endtask

  initial if (selected) begin
    notch_cfg_t cfg;
    fe_cfg_t    fe;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 0.8 : 6.0, REAL_IF_INPUT ? 0.6 : 2.0);
    for (int a = 0; a < NA; a++) begin
      pulse_amp[a] = REAL_IF_INPUT ? 8.0 : 40.0;
      pulse_rate[a] = 0.02;
    end
    fe = plain_cfg();
    fe.blank_enable = 1'b1;
    fe.blank_threshold = REAL_IF_INPUT ? 6'd2 : 6'd14;
    for (int a = 0; a < NA; a++) fe_cfg[a] = fe;
    cfg = notch_default_cfg();
    cfg.unit[0] = notch_unit(NOTCH_AUTO, 6, 9, 200);
    cfg.unit[1] = notch_unit(NOTCH_FORCED, 5, 10);
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
    $display("fe_notch_blank: CW with scattered pulses, units auto and forced");
    start();
    wait_slots(5000);
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_blank: %s, %0d blanked", notch_summary(a), fe_status[a].blank_count);
      check(fe_status[a].blank_count > 20, $sformatf("antenna %0d: too few samples blanked", a));
      check(notch_status[a].unit[0].notching, $sformatf("antenna %0d: unit 0 not engaged", a));
    end

    // A burst of blanked samples: zero out, resonance held, adaptation frozen
    for (int burst = 0; burst < 3; burst++) begin
      for (int a = 0; a < NA; a++) pulse_rate[a] = 1.0;
      wait_slots(6);
      freeze_check($sformatf("burst %0d", burst), 0, 100 + 150 * burst);
      for (int a = 0; a < NA; a++) pulse_rate[a] = 0.02;
      wait_slots(800);
    end

    // Absent antenna 1 samples while it is unpaired and while it underruns
    if (NA > 1) begin
      $display("fe_notch_blank: antenna 1 reset");
      fork
        reset_antenna(NA - 1, 40);
        freeze_check("antenna 1 unpaired", NA - 1, 30);
      join
      wait_slots(1000);
      $display("fe_notch_blank: antenna 1 slow by 2000 ppm, underruns");
      ant_ppm[NA-1] = -2000.0;
      allow_drops[NA-1] = 1'b1;
      wait_slots(3000);
      ant_ppm[NA-1] = 0.0;
      wait_slots(500);
      $display("fe_notch_blank: %0d underruns", fe_status[NA-1].underrun_count);
      check(fe_status[NA-1].underrun_count > 0, "antenna 1 never underran");
    end

    // Blank every other stretch with both units forced at the largest a
    cfg.unit[0] = notch_unit(NOTCH_FORCED, 8, 8);
    cfg.unit[1] = notch_unit(NOTCH_FORCED, 8, 12);
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    for (int round = 0; round < 10; round++) begin
      for (int a = 0; a < NA; a++) pulse_rate[a] = round % 2 == 0 ? 0.6 : 0.0;
      wait_slots(200 + rng.below(200));
    end
    for (int a = 0; a < NA; a++) $display("fe_notch_blank: %s", notch_summary(a));
    finish("fe_notch_blank");
  end
end
