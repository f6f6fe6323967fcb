// DC removal and blanking against the reference model

if (1) begin : fe_dc_blank
  bit selected = kg_tb_test_pkg::picked("fe_dc_blank");

  task automatic run_phase(input string what, input fe_cfg_t cfg, input int count);
    $display("fe_dc_blank: %s", what);
    for (int a = 0; a < NA; a++) set_cfg(a, cfg);
    wait_slots(count);
  endtask

  initial if (selected) begin
    fe_cfg_t cfg;
    longint  blanked;
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    for (int a = 0; a < NA; a++) begin
      ant_mode[a]   = MODE_ANALOG;
      ant_offset[a] = rng.uniform();
      if (REAL_IF_INPUT) begin
        sigma[a] = 1.6;
        tone_amp[a] = 0.9;
        offset_i[a] = 0.9;
        pulse_amp[a] = 6.0;
      end else begin
        sigma[a] = 4.0;
        offset_i[a] = 3.3 - 5.1 * a;
        offset_q[a] = -2.2 + 1.4 * a;
        pulse_amp[a] = 14.0;
      end
      pulse_rate[a] = 0.03;
    end
    start();
    wait_slots(100);

    cfg = plain_cfg();
    cfg.dc_enable = 1'b1;
    cfg.dc_shift = 4'd4;
    run_phase("DC removal, shift 4", cfg, 1500);

    cfg.dc_shift = 4'd11;
    run_phase("DC removal, shift 11", cfg, 3000);

    // The estimate should sit on the input offset
    if (!REAL_IF_INPUT) begin
      for (int a = 0; a < NA; a++) begin
        real estimate_i;
        real estimate_q;
        estimate_i = real'(dc_of(a, 0)) / 256.0;
        estimate_q = real'(dc_of(a, 1)) / 256.0;
        $display("fe_dc_blank: antenna %0d estimate (%0.2f, %0.2f), offset (%0.2f, %0.2f)", a, estimate_i, estimate_q,
                 offset_i[a], offset_q[a]);
        check(
            estimate_i - offset_i[a] < 0.7 && offset_i[a] - estimate_i < 0.7 &&
              estimate_q - offset_q[a] < 0.7 && offset_q[a] - estimate_q < 0.7,
            $sformatf("antenna %0d: DC estimate far from the offset", a));
      end
    end else begin
      // Lite removes DC before the mix, so the estimate follows the ADC offset and not the carrier
      $display("fe_dc_blank: lite estimate (%0d, %0d) of an offset of %0.2f", dc_of(0, 0), dc_of(0, 1), offset_i[0]);
      check(dc_of(0, 0) > 50 && dc_of(0, 1) == 0, $sformatf(
            "lite DC estimate (%0d, %0d) misses the ADC offset", dc_of(0, 0), dc_of(0, 1)));
    end

    cfg.blank_enable = 1'b1;
    cfg.blank_threshold = REAL_IF_INPUT ? 6'd2 : 6'd11;
    run_phase("blanking", cfg, 2000);
    blanked = fe_status[0].blank_count;
    check(blanked > 20, $sformatf("only %0d samples blanked", blanked));

    cfg.dc_enable = 1'b0;
    run_phase("DC removal off", cfg, 300);
    check(dc_of(0, 0) == 0 && dc_of(0, 1) == 0, "DC estimate not cleared while disabled");

    cfg.dc_enable = 1'b1;
    cfg.dc_shift  = 4'd0;
    run_phase("shift 0", cfg, 500);

    cfg.dc_shift = 4'd15;
    cfg.blank_threshold = REAL_IF_INPUT ? 6'd0 : 6'd5;
    run_phase("shift 15, low threshold", cfg, 1500);

    cfg.blank_enable = 1'b0;
    run_phase("blanking off", cfg, 300);
    check(fe_status[0].blank_count > blanked, "blank_count did not grow");
    $display("fe_dc_blank: %0d slots, blank_count %0d", slots.size(), fe_status[0].blank_count);
    finish("fe_dc_blank");
  end
end
