// Reset of each domain alone in mid-traffic

if (1) begin : fe_reset_domains
  bit selected = kg_tb_test_pkg::picked("fe_reset_domains");

  // The first core cycle after a reset shows a clean front end
  task automatic check_after_core_reset(input int cycles);
    reset_core(cycles);
    check(!slot.slot_start && !raw.valid && !decim.valid, "a bus is valid in the first cycle after core reset");
    check(slot.cycle == 5'd31 && slot.sample_n == '0, "slot bus not idle after core reset");
    check(!time_status.running, "time running in the first cycle after core reset");
    for (int a = 0; a < NA; a++) begin
      check(
          fe_status[a].overflow_count == '0 && fe_status[a].underrun_count == '0 &&
            fe_status[a].realign_count == '0 && fe_status[a].blank_count == '0,
          $sformatf("antenna %0d: counts not cleared by core reset", a));
      check(ant_gain[a] == 6'd32, $sformatf("antenna %0d: gain %0d after core reset", a, ant_gain[a]));
    end
  endtask

  initial if (selected) begin
    longint slots_before;
    #1;
    for (int a = 0; a < NA; a++) begin
      ant_offset[a] = rng.uniform();
      ant_jitter[a] = 0.04;
    end
    model_enable = 1'b1;
    $display("fe_reset_domains: start");
    start();
    wait_slots(400);

    // One-cycle core resets at scattered phases
    for (int round = 0; round < 6; round++) begin
      int length;
      length = round < 3 ? 1 : 1 + int'(rng.below(40));
      repeat (rng.below(50)) @(posedge clk);
      $display("fe_reset_domains: core reset of %0d cycles", length);
      check_after_core_reset(length);
      wait_slots(200);
      check(slots[$].n == 199, $sformatf("slot n %0d after 200 slots from core reset", slots[$].n));
    end

    // Antenna resets, time must keep running for antenna 1
    for (int round = 0; round < 4; round++) begin
      for (int a = NA - 1; a >= 0; a--) begin
        int length;
        length = round == 0 ? 1 : 1 + int'(rng.below(12));
        repeat (rng.below(40)) @(posedge clk);
        $display("fe_reset_domains: antenna %0d reset of %0d sample cycles", a, length);
        slots_before = slots.size();
        reset_antenna(a, length);
        wait_slots(300);
        if (a == 1) begin
          check(slots.size() - slots_before >= 300 + length - 2, "time stopped during an antenna 1 reset");
        end
        check(fe_status[a].overflow_count == '0, $sformatf("antenna %0d: overflow counted after reset", a));
      end
    end

    // Both antennas and the core together
    $display("fe_reset_domains: all domains at once");
    fork
      reset_antenna(0, 3);
      if (NA > 1) reset_antenna(NA - 1, 2);
      reset_core(1);
    join
    wait_slots(300);
    for (int a = 0; a < NA; a++) begin
      check(track_next[a] > 0, $sformatf("antenna %0d never realigned", a));
      check(fe_status[a].underrun_count == '0, $sformatf("antenna %0d: underruns after resets", a));
    end
    check(time_status.running, "time is not running at the end");
    finish("fe_reset_domains");
  end
end
