// AGC settling on a front-end gain model

if (1) begin : fe_agc_settle
  bit selected = kg_tb_test_pkg::picked("fe_agc_settle");

  localparam int WINDOW_LOG2 = 8;
  // Gain the model needs to bring the input back to its nominal spread
  localparam real SETTLE_GAIN = 32.0 + 20.0 * 0.60206 / 0.75;

  int lowest [NA];
  int highest[NA];

  task automatic watch_gain(input int windows);
    for (int a = 0; a < NA; a++) begin
      lowest[a]  = 63;
      highest[a] = 0;
    end
    repeat (windows << WINDOW_LOG2) begin
      @(posedge clk iff slot.slot_start);
      for (int a = 0; a < NA; a++) begin
        if (int'(ant_gain[a]) < lowest[a]) lowest[a] = int'(ant_gain[a]);
        if (int'(ant_gain[a]) > highest[a]) highest[a] = int'(ant_gain[a]);
      end
    end
  endtask

  initial if (selected) begin
    fe_cfg_t cfg;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    for (int a = 0; a < NA; a++) begin
      ant_mode[a] = MODE_ANALOG;
      ant_offset[a] = rng.uniform();
      sigma[a] = REAL_IF_INPUT ? 2.0 : 6.0;
      amplitude[a] = 0.25;
    end

    // Occupancy of a Gaussian at its nominal spread: 8.9% survey, 33% lite
    // The survey level is odd so that it falls on an input level
    cfg = plain_cfg();
    cfg.agc_enable = 1'b1;
    cfg.agc_window_log2 = 5'(WINDOW_LOG2);
    cfg.agc_level = REAL_IF_INPUT ? 6'd2 : 6'd13;
    cfg.agc_target = REAL_IF_INPUT ? 16'd85 : 16'd23;
    for (int a = 0; a < NA; a++) fe_cfg[a] = cfg;
    $display("fe_agc_settle: start at gain 32 with the input 12 dB low");
    start();

    // Climb one code per window, then hold near the settling gain
    watch_gain(40);
    watch_gain(30);
    for (int a = 0; a < NA; a++) begin
      $display("fe_agc_settle: antenna %0d gain %0d..%0d, expected near %0.1f", a, lowest[a], highest[a], SETTLE_GAIN);
      check(real'(lowest[a]) > SETTLE_GAIN - 4.0 && real'(highest[a]) < SETTLE_GAIN + 4.0, $sformatf(
            "antenna %0d: gain %0d..%0d did not settle near %0.1f", a, lowest[a], highest[a], SETTLE_GAIN));
      check(highest[a] - lowest[a] <= 5, $sformatf("antenna %0d: gain wanders over %0d codes", a, highest[a] - lowest[a]
            ));
    end

    // Host override and a frozen loop
    $display("fe_agc_settle: override to 10");
    cfg.gain_override = 1'b1;
    cfg.gain_value = 6'd10;
    for (int a = 0; a < NA; a++) set_cfg(a, cfg);
    wait_slots(2);
    for (int a = 0; a < NA; a++) check(ant_gain[a] == 6'd10 && fe_status[a].gain == 6'd10, "override not driven");
    watch_gain(4);
    for (int a = 0; a < NA; a++) check(lowest[a] == 10 && highest[a] == 10, "gain moved under override");

    $display("fe_agc_settle: release the override with the loop off");
    cfg.gain_override = 1'b0;
    cfg.agc_enable = 1'b0;
    for (int a = 0; a < NA; a++) set_cfg(a, cfg);
    for (int a = 0; a < NA; a++) amplitude[a] = 1.0;
    watch_gain(6);
    for (int a = 0; a < NA; a++) check(highest[a] == lowest[a], "gain moved with the loop off");

    $display("fe_agc_settle: loop on with the input 12 dB louder");
    cfg.agc_enable = 1'b1;
    for (int a = 0; a < NA; a++) set_cfg(a, cfg);
    watch_gain(40);
    watch_gain(20);
    for (int a = 0; a < NA; a++) begin
      $display("fe_agc_settle: antenna %0d gain %0d..%0d, expected near 32", a, lowest[a], highest[a]);
      check(lowest[a] > 28 && highest[a] < 36, $sformatf("antenna %0d: gain did not come back near 32", a));
    end
    finish("fe_agc_settle");
  end
end
