// Re-pairing after antenna resets

if (1) begin : fe_realign
  bit selected = kg_tb_test_pkg::picked("fe_realign");

  initial if (selected) begin
    longint pulses_before;
    bit stopped;
    #1;
    for (int a = 0; a < NA; a++) ant_offset[a] = rng.uniform();
    $display("fe_realign: start");
    start();
    wait_slots(600);
    check(fe_status[0].realign_count == '0 && realign_pulses == 0, "realignment reported at power-up");

    // Antenna 0 away for 100 samples while antenna 1 keeps sampling
    $display("fe_realign: antenna 0 reset for 100 sample cycles");
    stopped = 1'b1;
    fork
      reset_antenna(0, 100);
      begin
        repeat (40) @(posedge ant_clk[0]);
        for (int k = 0; k < 400; k++) begin
          @(posedge clk);
          if (slot.slot_start || time_status.running) stopped = 1'b0;
        end
      end
    join
    check(stopped, "time kept running during an antenna 0 reset");
    wait_slots(400);
    check(fe_status[0].realign_count == 16'd1, $sformatf("antenna 0 realign_count %0d", fe_status[0].realign_count));
    check(realign_pulses >= 1 && realign_pulses <= NA, $sformatf("%0d realign pulses", realign_pulses));
    check(fe_status[0].overflow_count == '0, "antenna 0 overflowed");
    if (NA > 1) begin
      check(fe_status[1].realign_count == 16'd1, $sformatf("antenna 1 realign_count %0d", fe_status[1].realign_count));
      check(fe_status[1].overflow_count == '0, "antenna 1 overflowed while antenna 0 was away");
      check(fe_status[1].paired, "antenna 1 did not pair again");
      check(track_next[1] > 0, "antenna 1 stream never realigned");
    end

    // Antenna 1 alone
    if (NA > 1) begin
      bit unpaired_seen;
      $display("fe_realign: antenna 1 reset");
      pulses_before = realign_pulses;
      unpaired_seen = 1'b0;
      fork
        reset_antenna(1, 5);
        repeat (300) begin
          @(posedge clk);
          if (!fe_status[1].paired) unpaired_seen = 1'b1;
        end
      join
      wait_slots(300);
      check(unpaired_seen, "antenna 1 stayed paired through its reset");
      check(fe_status[1].realign_count == 16'd2, $sformatf("antenna 1 realign_count %0d", fe_status[1].realign_count));
      check(fe_status[0].realign_count == 16'd1, "antenna 0 counted an antenna 1 reset");
      check(realign_pulses == pulses_before + 1, "antenna 1 re-pairing did not pulse realign_event once");
      check(fe_status[1].paired && track_next[1] > 0, "antenna 1 did not pair again");
    end

    // A core reset is not a realignment
    $display("fe_realign: core reset");
    pulses_before = realign_pulses;
    reset_core(2);
    wait_slots(300);
    check(realign_pulses == pulses_before, "core reset reported a realignment");
    for (int a = 0; a < NA; a++) check(fe_status[a].realign_count == '0, "realign_count survived core reset");
    check(error_pulses == 0, "sample error during realignment");
    finish("fe_realign");
  end
end
