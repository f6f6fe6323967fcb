// Noise alone with the default settings in auto

if (1) begin : fe_notch_bypass
  bit selected = kg_tb_test_pkg::picked("fe_notch_bypass");

  longint compared;

  // Compare every slot sample with the blanker's sample of the model
  always @(posedge clk) begin
    if (selected && model_enable && rst_n && slot.slot_start) begin
      #1;
      for (int a = 0; a < NA; a++) begin
        check(slots[$].sample_i[a] == models[a].blank_i && slots[$].sample_q[a] == models[a].blank_q,
              $sformatf("n %0d antenna %0d: sample (%0d, %0d), blanker (%0d, %0d)", slots[$].n, a,
                        slots[$].sample_i[a], slots[$].sample_q[a], models[a].blank_i, models[a].blank_q));
        compared++;
      end
    end
  end

  initial if (selected) begin
    notch_cfg_t cfg;
    fe_cfg_t    fe;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(0.0, REAL_IF_INPUT ? 1.0 : 6.0);
    for (int a = 0; a < NA; a++) begin
      pulse_amp[a] = REAL_IF_INPUT ? 8.0 : 40.0;
      pulse_rate[a] = 0.01;
    end
    fe = plain_cfg();
    fe.blank_enable = 1'b1;
    fe.blank_threshold = REAL_IF_INPUT ? 6'd2 : 6'd14;
    for (int a = 0; a < NA; a++) fe_cfg[a] = fe;
    cfg = notch_default_cfg();
    for (int unit = 0; unit < NOTCH_UNITS; unit++) cfg.unit[unit].mode = NOTCH_AUTO;
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
    $display("fe_notch_bypass: noise alone, both units in auto with the defaults");
    start();
    wait_slots(30000);
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_bypass: %s", notch_summary(a));
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        check(notch_status[a].unit[unit].engage_count == '0 && !notch_status[a].unit[unit].notching,
              $sformatf("antenna %0d unit %0d engaged on noise", a, unit));
      end
      check(!notch_status[a].flag, $sformatf("antenna %0d: notch flag set on noise", a));
      check(models[a].notch.notched_samples == 0, $sformatf("antenna %0d: the model notched noise", a));
    end
    check(events_matched == 0, $sformatf("%0d notch events on noise", events_matched));
    $display("fe_notch_bypass: %0d samples equal to the blanker's", compared);
    check(compared >= 29990 * NA, "too few samples compared");
    finish("fe_notch_bypass");
  end
end
