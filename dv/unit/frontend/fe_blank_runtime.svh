// Blanking thresholds changed while samples flow

if (1) begin : fe_blank_runtime
  bit selected = kg_tb_test_pkg::picked("fe_blank_runtime");

  // Change one antenna's blanking on a random cycle of a slot
  task automatic change_blank(input int antenna, input bit enable, input int threshold);
    repeat (rng.below(CYCLES_PER_SAMPLE)) @(posedge clk);
    fe_cfg[antenna].blank_enable = enable;
    fe_cfg[antenna].blank_threshold = 6'(threshold);
  endtask

  initial if (selected) begin
    fe_cfg_t cfg;
    int      high[NA];
    int      low[NA];
    longint  start_count[NA];
    longint  counted[NA][3];
    #1;
    for (int a = 0; a < NA; a++) counted[a] = '{0, 0, 0};
    track_enable = 1'b0;
    model_enable = 1'b1;
    for (int a = 0; a < NA; a++) begin
      ant_mode[a] = MODE_ANALOG;
      ant_offset[a] = rng.uniform();
      if (REAL_IF_INPUT) begin
        sigma[a] = 1.0;
        pulse_amp[a] = 6.0;
        high[a] = 2;
        low[a] = 0;
      end else begin
        sigma[a] = 3.0;
        pulse_amp[a] = 12.0 + 2.0 * a;
        high[a] = 11 + a;
        low[a] = 5 + a;
      end
      pulse_rate[a] = 0.05;
    end
    cfg = plain_cfg();
    cfg.blank_enable = 1'b1;
    for (int a = 0; a < NA; a++) begin
      cfg.blank_threshold = 6'(high[a]);
      fe_cfg[a] = cfg;
    end
    start();
    wait_slots(200);

    // Lower, raise and switch off each antenna's threshold in turn, on any cycle of a slot
    for (int round = 0; round < 6; round++) begin
      for (int a = 0; a < NA; a++) start_count[a] = fe_status[a].blank_count;
      for (int a = 0; a < NA; a++) begin
        case ((round + a) % 3)
          0: change_blank(a, 1'b1, high[a]);
          1: change_blank(a, 1'b1, low[a]);
          default: change_blank(a, 1'b0, low[a]);
        endcase
      end
      wait_slots(300 + rng.below(200));
      for (int a = 0; a < NA; a++) begin
        longint delta;
        delta = fe_status[a].blank_count - start_count[a];
        counted[a][(round+a)%3] += delta;
        $display("fe_blank_runtime: round %0d antenna %0d %s threshold %0d: %0d blanked", round, a,
                 fe_cfg[a].blank_enable ? "on," : "off,", fe_cfg[a].blank_threshold, delta);
      end
    end

    // The counts follow the thresholds on each antenna
    for (int a = 0; a < NA; a++) begin
      check(counted[a][0] > 0, $sformatf("antenna %0d: the high threshold blanked nothing", a));
      check(counted[a][1] > counted[a][0], $sformatf("antenna %0d: the low threshold blanked no more", a));
      check(counted[a][2] <= counted[a][1] / 4, $sformatf("antenna %0d: blanking kept on while off", a));
    end
    $display("fe_blank_runtime: %0d slots checked against the model", slots.size());
    finish("fe_blank_runtime");
  end
end
