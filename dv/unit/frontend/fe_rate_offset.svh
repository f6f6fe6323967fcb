// Overflow and underrun counting under a frequency offset

if (1) begin : fe_rate_offset
  bit selected = kg_tb_test_pkg::picked("fe_rate_offset");

  longint missing_slots;
  bit     count_missing;

  // Count zero samples of a paired antenna 1
  always @(posedge clk) begin
    if (rst_n && slot.slot_start && count_missing && NA > 1) begin
      if (raw.sample[NA-1] == '0) missing_slots++;
    end
  end

  initial if (selected) begin
    longint drops;
    #1;
    for (int a = 0; a < NA; a++) begin
      ant_offset[a] = rng.uniform();
      ant_jitter[a] = 0.03;
    end
    pairing_check = 1'b0;
    $display("fe_rate_offset: start");
    start();
    wait_slots(300);

    if (NA > 1) begin
      // Antenna 1 fast, then slow
      $display("fe_rate_offset: antenna 1 at +5000 ppm");
      allow_drops[1] = 1'b1;
      ant_ppm[1] = 5000.0;
      wait_slots(3000);
      check(fe_status[1].overflow_count > 0, "no overflow on a fast antenna 1");

      // Leave an odd count, so the overflow toggle rests high for the reset at the end
      while (!fe_status[1].overflow_count[0]) wait_slots(1);
      check(fe_status[1].underrun_count == 0, "underrun on a fast antenna 1");

      $display("fe_rate_offset: antenna 1 at -5000 ppm");
      ant_ppm[1] = -5000.0;
      count_missing = 1'b1;
      wait_slots(3000);
      count_missing = 1'b0;
      check(fe_status[1].overflow_count == 16'(skipped[1]), $sformatf(
            "antenna 1: overflow_count %0d, %0d samples lost", fe_status[1].overflow_count, skipped[1]));
      check(fe_status[1].underrun_count > 0, "no underrun on a slow antenna 1");
      check(longint'(fe_status[1].underrun_count) == missing_slots, $sformatf(
            "antenna 1: underrun_count %0d, %0d zero samples", fe_status[1].underrun_count, missing_slots));
      check(error_pulses == longint'(fe_status[1].overflow_count) + longint'(fe_status[1].underrun_count), $sformatf(
            "%0d sample_error_event pulses for %0d errors",
            error_pulses,
            fe_status[1].overflow_count + fe_status[1].underrun_count
            ));
      ant_ppm[1] = 0.0;
    end

    // Antenna 0 faster than the slot timer takes samples
    $display("fe_rate_offset: antenna 0 at +5000 ppm");
    allow_drops[0] = 1'b1;
    ant_ppm[0] = 5000.0;
    wait_slots(3000);
    check(fe_status[0].overflow_count > 0, "no overflow on a fast antenna 0");
    while (!fe_status[0].overflow_count[0]) wait_slots(1);
    check(fe_status[0].underrun_count == 0, "antenna 0 counted an underrun");

    // Stop the sample clocks and let the FIFOs drain
    $display("fe_rate_offset: stop the sample clocks");
    ant_run[0] = 1'b0;
    if (NA > 1) ant_run[NA-1] = 1'b0;
    repeat (40 * CYCLES_PER_SAMPLE) @(posedge clk);
    drops = log_code[0].size() - first_index[0] - delivered[0];
    check(longint'(fe_status[0].overflow_count) == drops, $sformatf(
          "antenna 0: overflow_count %0d, %0d samples lost", fe_status[0].overflow_count, drops));
    check(!slot.slot_start && slot.cycle == 5'd31, "slots continue with antenna 0 stopped");

    // An antenna reset must not count an overflow
    $display("fe_rate_offset: restart and reset the antennas");
    begin
      logic [NA-1:0][COUNT_W-1:0] counts;
      for (int a = 0; a < NA; a++) counts[a] = fe_status[a].overflow_count;
      track_enable = 1'b0;
      for (int a = 0; a < NA; a++) begin
        ant_ppm[a] = 0.0;
        ant_run[a] = 1'b1;
      end
      fork
        reset_antenna(0, 2);
        if (NA > 1) reset_antenna(NA - 1, 2);
      join
      wait_slots(200);
      for (int a = 0; a < NA; a++) begin
        check(fe_status[a].overflow_count == counts[a], $sformatf(
              "antenna %0d: overflow_count %0d after reset, %0d before", a, fe_status[a].overflow_count, counts[a]));
      end
    end
    finish("fe_rate_offset");
  end
end
