// Sample order through the FIFO across phase and jitter

if (1) begin : fe_fifo_order
  bit selected = kg_tb_test_pkg::picked("fe_fifo_order");

  initial if (selected) begin
    #1;
    for (int a = 0; a < NA; a++) begin
      ant_offset[a] = rng.uniform();
      ant_jitter[a] = 0.06;
    end
    model_enable = 1'b1;
    $display("fe_fifo_order: start with offsets and 6%% jitter");
    start();
    wait_slots(1500);

    // Sweep the phase of every antenna against the core clock
    for (int a = 0; a < NA; a++) begin
      $display("fe_fifo_order: sweep antenna %0d phase", a);
      ant_ppm[a] = 400.0;
      wait_slots(2500);
      ant_ppm[a] = 0.0;
      wait_slots(300);
    end

    // Count what came through
    for (int a = 0; a < NA; a++) begin
      check(fe_status[a].overflow_count == '0, $sformatf(
            "antenna %0d: overflow_count %0d", a, fe_status[a].overflow_count));
      check(fe_status[a].underrun_count == '0, $sformatf(
            "antenna %0d: underrun_count %0d", a, fe_status[a].underrun_count));
      check(fe_status[a].realign_count == '0, $sformatf("antenna %0d: realign_count %0d", a, fe_status[a].realign_count
            ));
      check(skipped[a] == 0, $sformatf("antenna %0d: %0d samples skipped", a, skipped[a]));
      check(delivered[a] > longint'(slots.size()) - 8, $sformatf(
            "antenna %0d: %0d delivered in %0d slots", a, delivered[a], slots.size()));
      check(log_code[a].size() - delivered[a] <= 16, $sformatf(
            "antenna %0d: %0d taken, %0d delivered", a, log_code[a].size(), delivered[a]));
    end
    check(delivered[0] == longint'(slots.size()), "antenna 0 missed a slot");
    check(error_pulses == 0 && realign_pulses == 0, "unexpected event pulse");
    check(decim_seen > longint'(slots.size() / DECIMATION) - 2, "too few decimated samples");
    check(time_status.running && fe_status[0].paired, "time is not running");
    if (NA > 1) check(fe_status[1].paired, "antenna 1 is not paired");
    $display("fe_fifo_order: %0d slots, %0d decimated", slots.size(), decim_seen);
    finish("fe_fifo_order");
  end
end
