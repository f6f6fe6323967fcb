// Clipped full-scale CW at a = 8, and requantizer clipping

if (1) begin : fe_notch_clip
  bit selected = kg_tb_test_pkg::picked("fe_notch_clip");

  initial if (selected) begin
    notch_cfg_t cfg;
    longint     clips_before[NA];
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    notch_stimulus(REAL_IF_INPUT ? 20.0 : 200.0, 0.0);
    cfg = notch_default_cfg();
    cfg.unit[0] = notch_unit(NOTCH_FORCED, 8, 8);
    cfg.unit[1] = notch_unit(NOTCH_AUTO, 8, 8, 500);
    for (int a = 0; a < NA; a++) notch_cfg[a] = cfg;
    $display("fe_notch_clip: clipped full-scale CW, a = 8");
    start();
    wait_slots(6000);

    // The largest resonance fits the AR state
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_clip: %s", notch_summary(a));
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        check(!notch_status[a].unit[unit].xf_limit && !models[a].notch.xf_limit[unit],
              $sformatf("antenna %0d unit %0d: xf_limit %0d, model %0d", a, unit,
                        notch_status[a].unit[unit].xf_limit, models[a].notch.xf_limit[unit]));
      end
      check(status_z2(a, 0) > (longint'(15) << 24), $sformatf("antenna %0d: zero not near the circle", a));
    end

    // A short period between CW changes, then noise added
    for (int round = 0; round < 4; round++) begin
      for (int a = 0; a < NA; a++) tone_hz[a] = (rng.uniform() - 0.5) * 0.8 * real'(SAMPLE_RATE_HZ) /
                                                 (REAL_IF_INPUT ? 4.0 : 1.0);
      wait_slots(1500);
    end
    for (int a = 0; a < NA; a++) sigma[a] = REAL_IF_INPUT ? 0.5 : 3.0;
    wait_slots(1500);
    for (int a = 0; a < NA; a++) begin
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        check(!notch_status[a].unit[unit].xf_limit, $sformatf("antenna %0d unit %0d: xf_limit set", a, unit));
      end
    end

    // Drop a from 8 to 3 under a full resonance, so that y saturates for a few samples
    for (int round = 0; round < 3; round++) begin
      longint section_clips[NA];
      for (int a = 0; a < NA; a++) section_clips[a] = models[a].notch.clip_count[0];
      cfg.unit[0].a = 4'd3;
      for (int a = 0; a < NA; a++) change_notch(a, cfg);
      wait_slots(300);
      for (int a = 0; a < NA; a++) begin
        $display("fe_notch_clip: a 8 to 3, antenna %0d unit 0 clip_count %0d, model %0d", a,
                 notch_status[a].unit[0].clip_count, models[a].notch.clip_count[0]);
      end
      cfg.unit[0].a = 4'd8;
      for (int a = 0; a < NA; a++) change_notch(a, cfg);
      wait_slots(1500);
    end
    if (!REAL_IF_INPUT) begin
      for (int a = 0; a < NA; a++) check(notch_status[a].unit[0].clip_count > 0, $sformatf(
            "antenna %0d: y never saturated after a fell from 8 to 3", a));
    end

    // Gain override high enough that the requantizer clips
    $display("fe_notch_clip: gain override 160");
    for (int a = 0; a < NA; a++) clips_before[a] = notch_status[a].clip_count;
    cfg.gain_override = 1'b1;
    cfg.gain_value = 8'd160;
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(1000);
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_clip: %s", notch_summary(a));
      check(notch_status[a].clip_count > clips_before[a], $sformatf("antenna %0d: requantizer never clipped", a));
    end

    // Automatic gain with a level far above the range clips as well
    cfg.gain_override = 1'b0;
    cfg.level = 8'd255;
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(1000);
    cfg.level = 8'd0;
    for (int a = 0; a < NA; a++) change_notch(a, cfg);
    wait_slots(1000);
    for (int a = 0; a < NA; a++) begin
      $display("fe_notch_clip: %s", notch_summary(a));
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        $display("fe_notch_clip: antenna %0d unit %0d clip_count %0d, model %0d", a, unit,
                 notch_status[a].unit[unit].clip_count, models[a].notch.clip_count[unit]);
      end
    end
    finish("fe_notch_clip");
  end
end
