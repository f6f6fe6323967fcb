// Resets of each domain with a notch engaged

if (1) begin : fe_notch_reset
  bit selected = kg_tb_test_pkg::picked("fe_notch_reset");

  notch_cfg_t engaged_cfg;
  notch_cfg_t other_cfg;

  // Wait until unit 0 of every antenna notches
  task automatic wait_engaged(input string what);
    int count;
    count = 0;
    while (count < 20000) begin
      bit all;
      wait_slots(1);
      count++;
      all = 1'b1;
      for (int a = 0; a < NA; a++) all &= notch_status[a].unit[0].notching;
      if (all) break;
    end
    for (int a = 0; a < NA; a++) begin
      check(notch_status[a].unit[0].notching, $sformatf("%s: antenna %0d unit 0 not engaged", what, a));
    end
    $display("fe_notch_reset: %s: engaged after %0d slots", what, count);
  endtask

  // Change every antenna's notch settings in the first cycle after a reset ends
  function automatic void change_all(input notch_cfg_t cfg);
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
  endfunction

  initial if (selected) begin
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 1.5 : 10.0, REAL_IF_INPUT ? 0.8 : 3.0);
    engaged_cfg = notch_default_cfg();
    engaged_cfg.unit[0] = notch_unit(NOTCH_AUTO, 6, 9, 150);
    engaged_cfg.unit[1] = notch_unit(NOTCH_AUTO, 5, 10, 150);
    engaged_cfg.settle = 32'd400;
    other_cfg = engaged_cfg;
    other_cfg.unit[0] = notch_unit(NOTCH_FORCED, 7, 8);
    other_cfg.unit[1] = notch_unit(NOTCH_FIXED, 4);
    other_cfg.unit[1].fixed_z = zero_of(-3000, 8000);
    other_cfg.level = REAL_IF_INPUT ? 8'd20 : 8'd45;
    change_all(engaged_cfg);
    start();

    for (int round = 0; round < 2; round++) begin
      // Core reset in mid-traffic, then new settings in its first cycle
      wait_engaged($sformatf("round %0d before core reset", round));
      repeat (rng.below(CYCLES_PER_SAMPLE)) @(posedge clk);
      $display("fe_notch_reset: core reset");
      reset_core(1 + rng.below(20));
      change_all(round == 0 ? other_cfg : engaged_cfg);
      for (int a = 0; a < NA; a++) begin
        check(notch_status[a].clip_count == '0 && !notch_status[a].flag,
              $sformatf("antenna %0d: notch status not cleared by core reset", a));
        for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
          check(!notch_status[a].unit[unit].notching && notch_status[a].unit[unit].engage_count == '0 &&
                  notch_status[a].unit[unit].clip_count == '0 && !notch_status[a].unit[unit].xf_limit &&
                  $signed(notch_status[a].unit[unit].z.i) == (REST_I >>> 8) && notch_status[a].unit[unit].z.q == '0,
                $sformatf("antenna %0d unit %0d: status %p not cleared by core reset", a, unit,
                          notch_status[a].unit[unit]));
        end
      end
      check(!notch_bus.valid, "notch event valid in the first cycle after core reset");
      check(slot.notch_flag == '0, "notch flag set in the first cycle after core reset");
      wait_slots(300);
      change_all(engaged_cfg);

      // Each antenna reset alone, then new settings in the first cycle after it
      for (int a = NA - 1; a >= 0; a--) begin
        wait_engaged($sformatf("round %0d before antenna %0d reset", round, a));
        repeat (rng.below(40)) @(posedge clk);
        $display("fe_notch_reset: antenna %0d reset", a);
        reset_antenna(a, 1 + rng.below(12));
        change_all(round == 0 ? other_cfg : engaged_cfg);
        wait_slots(600);
        change_all(engaged_cfg);
      end
    end
    wait_slots(500);
    finish("fe_notch_reset");
  end
end
