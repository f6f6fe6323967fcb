// Unit settings rewritten at every slot start through an engage

if (1) begin : fe_notch_settings
  bit selected = kg_tb_test_pkg::picked("fe_notch_settings");

  localparam int HOLD = 300;
  localparam int MAX_SLOTS = 12000;

  initial if (selected) begin
    notch_cfg_t cfg;
    longint     engaged_at[NA];
    longint     engages_before[NA];
    int         rewrites;
    bit         all_engaged;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 1.5 : 10.0, REAL_IF_INPUT ? 1.0 : 4.0);
    for (int a = 0; a < NA; a++) tone_amp[a] = 0.0;
    cfg = notch_default_cfg();
    cfg.unit[0] = notch_unit(NOTCH_AUTO, 5, 8, HOLD);
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
    $display("fe_notch_settings: unit 0 in auto on noise, hold %0d", HOLD);
    start();
    wait_slots(500);
    for (int a = 0; a < NA; a++) begin
      check(!notch_status[a].unit[0].notching, $sformatf("antenna %0d: unit 0 engaged on noise, %s", a,
                                                          notch_summary(a)));
      engages_before[a] = longint'(notch_status[a].unit[0].engage_count);
      engaged_at[a] = -1;
    end

    // Rewrite step shift, thresholds and hold just after every slot start until each unit 0 engages
    $display("fe_notch_settings: CW on, unit 0 settings rewritten at every slot start");
    for (int a = 0; a < NA; a++) tone_amp[a] = REAL_IF_INPUT ? 1.5 : 10.0;
    rewrites = 0;
    all_engaged = 1'b0;
    while (!all_engaged && rewrites < MAX_SLOTS) begin
      cfg.unit[0].step_shift = NOTCH_SHIFT_W'(rewrites % 2 == 0 ? 9 : 8);
      cfg.unit[0].hold = NOTCH_HOLD_W'(HOLD - 8 + int'(rng.below(16)));
      cfg.unit[0].on_threshold = 16'(notch_default_cfg().unit[0].on_threshold + rng.below(64));
      cfg.unit[0].off_threshold = 16'(notch_default_cfg().unit[0].off_threshold - rng.below(64));
      for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
      rewrites++;
      wait_slots(1);
      all_engaged = 1'b1;
      for (int a = 0; a < NA; a++) begin
        if (engaged_at[a] < 0 && notch_status[a].unit[0].notching) engaged_at[a] = slots[$].n;
        if (engaged_at[a] < 0) all_engaged = 1'b0;
      end
    end
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_settings: %s, engaged at n %0d after %0d rewrites", notch_summary(a), engaged_at[a],
               rewrites);
      check(engaged_at[a] > 0, $sformatf("antenna %0d: unit 0 never engaged while its settings changed", a));
      check(longint'(notch_status[a].unit[0].engage_count) > engages_before[a],
            $sformatf("antenna %0d: engage_count did not rise", a));
    end

    // Hold the last settings and keep comparing for a while
    wait_slots(300);
    $display("fe_notch_settings: %0d slots compared with the model", slots.size());
    finish("fe_notch_settings");
  end
end
