// AGC statistics ahead of the blanker

if (1) begin : fe_agc_blanking
  bit selected = kg_tb_test_pkg::picked("fe_agc_blanking");

  localparam int WINDOW_LOG2 = 7;

  initial if (selected) begin
    fe_cfg_t cfg;
    int gain_before[NA];
    longint blank_before[NA];
    longint blank_after[NA];
    #1;
    track_enable = 1'b0;
    model_enable = 1'b1;
    for (int a = 0; a < NA; a++) begin
      ant_mode[a] = MODE_ANALOG;
      ant_offset[a] = rng.uniform();
      sigma[a] = REAL_IF_INPUT ? 2.0 : 6.0;
    end

    cfg = plain_cfg();
    cfg.agc_enable = 1'b1;
    cfg.agc_window_log2 = 5'(WINDOW_LOG2);
    cfg.agc_level = REAL_IF_INPUT ? 6'd2 : 6'd12;
    cfg.agc_target = REAL_IF_INPUT ? 16'd16 : 16'd11;
    cfg.blank_enable = 1'b1;
    cfg.blank_threshold = REAL_IF_INPUT ? 6'd2 : 6'd13;
    for (int a = 0; a < NA; a++) fe_cfg[a] = cfg;
    $display("fe_agc_blanking: settle at the nominal level");
    start();
    wait_slots(40 << WINDOW_LOG2);
    for (int a = 0; a < NA; a++) gain_before[a] = int'(ant_gain[a]);

    // Input 18 dB up: nearly every sample is over the blanking threshold
    $display("fe_agc_blanking: input level steps up 18 dB");
    for (int a = 0; a < NA; a++) begin
      amplitude[a] = 8.0;
      blank_before[a] = fe_status[a].blank_count;
    end
    wait_slots(4 << WINDOW_LOG2);
    for (int a = 0; a < NA; a++) begin
      longint blanked;
      blanked = fe_status[a].blank_count - blank_before[a];
      $display("fe_agc_blanking: antenna %0d blanked %0d of %0d samples after the step", a, blanked, 4 << WINDOW_LOG2);
      check(blanked > (2 << WINDOW_LOG2), $sformatf("antenna %0d: the step did not blank most samples", a));
      check(fe_status[a].agc_high_count > 32'(cfg.agc_target), $sformatf(
            "antenna %0d: agc_high_count %0d does not see the blanked samples", a, fe_status[a].agc_high_count));
      check(int'(ant_gain[a]) < gain_before[a], $sformatf("antenna %0d: gain did not start down", a));
    end

    // The loop must pull the gain down until blanking is rare again
    wait_slots(40 << WINDOW_LOG2);
    for (int a = 0; a < NA; a++) blank_before[a] = fe_status[a].blank_count;
    wait_slots(8 << WINDOW_LOG2);
    for (int a = 0; a < NA; a++) begin
      blank_after[a] = fe_status[a].blank_count - blank_before[a];
      $display("fe_agc_blanking: antenna %0d gain %0d -> %0d, blanked %0d of %0d at the end", a, gain_before[a],
               ant_gain[a], blank_after[a], 8 << WINDOW_LOG2);
      check(int'(ant_gain[a]) <= gain_before[a] - 20, $sformatf("antenna %0d: gain only fell to %0d", a, ant_gain[a]));
      // The lite blanker at 2 removes every magnitude sample, so about the target share stays blanked
      check(blank_after[a] < ((REAL_IF_INPUT ? 2 : 1) << WINDOW_LOG2), $sformatf(
            "antenna %0d: still blanking %0d samples", a, blank_after[a]));
    end
    finish("fe_agc_blanking");
  end
end
