// Random notch settings and interferers

if (1) begin : fe_notch_random
  bit selected = kg_tb_test_pkg::picked("fe_notch_random");

  function automatic notch_cfg_t random_cfg();
    notch_cfg_t cfg;
    cfg = notch_default_cfg();
    for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
      cfg.unit[unit].mode = notch_mode_e'(rng.below(4));
      cfg.unit[unit].a = NOTCH_A_W'(1 + rng.below(10));
      cfg.unit[unit].step_shift = NOTCH_SHIFT_W'(rng.below(16));
      cfg.unit[unit].on_threshold = NOTCH_THRESHOLD_W'(rng.below(65536));
      cfg.unit[unit].off_threshold = NOTCH_THRESHOLD_W'(rng.below(65536));
      cfg.unit[unit].hold = NOTCH_HOLD_W'(rng.below(4) == 0 ? rng.below(3) : rng.below(1000));
      cfg.unit[unit].fixed_z = zero_of(int'(rng.below(40000)) - 20000, int'(rng.below(40000)) - 20000);
    end
    cfg.settle = 32'(rng.below(2000));
    cfg.level = NOTCH_GAIN_W'(rng.below(4) == 0 ? rng.below(256) : (REAL_IF_INPUT ? 15 : 49) + rng.below(17) - 8);
    cfg.gain_override = rng.below(4) == 0;
    cfg.gain_value = NOTCH_GAIN_W'(rng.below(256));
    return cfg;
  endfunction

  initial if (selected) begin
    fe_cfg_t fe;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 1.0 : 8.0, REAL_IF_INPUT ? 1.0 : 4.0);
    for (int a = 0; a < NA; a++) pulse_amp[a] = REAL_IF_INPUT ? 8.0 : 40.0;
    fe = plain_cfg();
    fe.dc_enable = 1'b1;
    fe.dc_shift = 4'd9;
    fe.blank_enable = 1'b1;
    fe.blank_threshold = REAL_IF_INPUT ? 6'd2 : 6'd14;
    for (int a = 0; a < NA; a++) fe_cfg[a] = fe;
    start();
    wait_slots(50);

    for (int phase = 0; phase < 16; phase++) begin
      $display("fe_notch_random: phase %0d", phase);
      for (int a = 0; a < NA; a++) begin
        tone_amp[a] = rng.uniform() * (REAL_IF_INPUT ? 2.0 : 16.0);
        tone_hz[a] = (rng.uniform() - 0.5) * 0.9 * real'(SAMPLE_RATE_HZ) / (REAL_IF_INPUT ? 4.0 : 1.0);
        sigma[a] = (0.2 + rng.uniform()) * (REAL_IF_INPUT ? 1.0 : 5.0);
        offset_i[a] = REAL_IF_INPUT ? 0.0 : (rng.uniform() - 0.5) * 4.0;
        offset_q[a] = REAL_IF_INPUT ? 0.0 : (rng.uniform() - 0.5) * 4.0;
        pulse_rate[a] = rng.below(3) == 0 ? 0.05 : 0.0;
        change_notch(a, random_cfg());
      end
      wait_slots(1000 + rng.below(1000));
      for (int a = 0; a < NA; a++) $display("fe_notch_random:   %s", notch_summary(a));
    end
    $display("fe_notch_random: %0d slots, %0d events matched", slots.size(), events_matched);
    $display("fe_notch_random: %0d updates refused by the bound, %0d of them pulled the zero in", notch_refused(),
             notch_pulled_in());
    finish("fe_notch_random");
  end
end
