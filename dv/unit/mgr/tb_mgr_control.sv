// Channel manager control test

module tb_mgr_control;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import tb_mgr_pkg::*;

  `include "tb_mgr_harness.svh"

  // Watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_mgr_control: watchdog expired at cycle %0d", cycle_count);
  end

  task automatic send_loss(int channel, gen_t generation);
    @(negedge clk);
    loss_events.valid = 1'b1;
    loss_events.data  = '{channel_t'(channel), generation};
    while (!loss_events.ready) @(negedge clk);
    @(posedge clk);
    loss_events.valid <= 1'b0;
  endtask

  function automatic host_cmd_t start_cmd(int channel, bit reacquire);
    host_cmd_t cmd;
    cmd = random_start(channel);
    cmd.ref_sample = sample_now;
    cmd.loop_cfg.reacquire = reacquire;
    return cmd;
  endfunction

  task automatic check_status(string phase_name);
    logic [MAX_CHANNELS-1:0] active_expect;
    logic [MAX_CHANNELS-1:0] reacq_expect;
    active_expect = '0;
    reacq_expect  = '0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      active_expect[k] = model_active[k];
      reacq_expect[k]  = model_reacq_pending[k];
    end
    check(status.active == active_expect, $sformatf(
          "%s: active %h, expected %h", phase_name, status.active, active_expect));
    check(status.reacq_pending == reacq_expect, $sformatf(
          "%s: reacquisition %h, expected %h", phase_name, status.reacq_pending, reacq_expect));
  endtask

  // Releases after loss come in channel order chosen by the hardware, so match them per channel
  task automatic check_releases(bit released[NUM_CHANNELS], string phase_name);
    int lane_count[NUM_CHANNELS];
    int loop_count[NUM_CHANNELS];
    int bad;
    bad = 0;
    foreach (lane_count[k]) begin
      lane_count[k] = 0;
      loop_count[k] = 0;
    end
    foreach (lane_seen[k]) begin
      int ch;
      ch = int'(lane_seen[k].lane) * 8 + int'(lane_seen[k].slot);
      lane_count[ch]++;
      if (lane_seen[k].payload.op != CMD_STOP || lane_seen[k].gen != model_gen[ch] + 1'b1 ||
          lane_seen[k].apply_sample != sample_now + SAMPLE_N_W'(START_MARGIN)) begin
        bad++;
        $display("  unexpected lane command %p", lane_seen[k]);
      end
    end
    foreach (loop_seen[k]) begin
      int ch;
      ch = int'(loop_seen[k].channel);
      loop_count[ch]++;
      if (loop_seen[k].kind != LOOP_ITEM_STOP || loop_seen[k].gen != model_gen[ch] + 1'b1) begin
        bad++;
        $display("  unexpected loop item %p", loop_seen[k]);
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (lane_count[ch] != int'(released[ch]) || loop_count[ch] != int'(released[ch])) begin
        bad++;
        $display("  channel %0d: %0d lane and %0d loop stops, expected %0d", ch, lane_count[ch], loop_count[ch],
                 released[ch]);
      end
      if (released[ch]) begin
        model_gen[ch]++;
        model_active[ch] = 0;
        model_allocated[ch] = 0;
      end
    end
    check(bad == 0, $sformatf("%s: %0d release mismatches", phase_name, bad));
    $display("%s: %0d releases checked", phase_name, lane_seen.size());
    lane_seen.delete();
    loop_seen.delete();
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    host_cmd_t cmd;
    bit released[NUM_CHANNELS];
    int reacq_total;
    int release_total;
    longint first_accept;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("tb_mgr_control: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);
    host_cmds.valid = 1'b0;
    host_cmds.data = '0;
    loss_events.valid = 1'b0;
    loss_events.data = '0;
    model_reset();
    do_reset();
    time_running = 1'b0;

    // Generations through start, stop, restart and release
    issue(start_cmd(0, 0));
    issue(blank_cmd(HOST_CMD_STOP, 0));
    issue(start_cmd(0, 0));
    issue(blank_cmd(HOST_CMD_RELEASE, 0));
    issue(blank_cmd(HOST_CMD_RELEASE, 0));
    issue(start_cmd(0, 0));
    issue(start_cmd(NUM_CHANNELS - 1, 0));
    compare_outputs("generations");
    check(dut.gen[0] == 8'd6, $sformatf("channel 0 generation %0d, expected 6", dut.gen[0]));
    check_status("generations");

    // Generation wraps after 256 starts
    for (int k = 0; k < 130; k++) begin
      issue(blank_cmd(HOST_CMD_STOP, 1));
      issue(start_cmd(1, 0));
    end
    compare_outputs("generation wrap");
    check(dut.gen[1] == model_gen[1], "generation wrap");

    // Refused commands
    issue(start_cmd(0, 0));
    issue(start_cmd(NUM_CHANNELS, 0));
    issue(start_cmd(63, 0));
    issue(blank_cmd(HOST_CMD_STOP, NUM_CHANNELS));
    issue(blank_cmd(HOST_CMD_LOOP, 2));
    issue(blank_cmd(HOST_CMD_MOVE, 2));
    issue(blank_cmd(host_cmd_e'(6), 0));
    issue(blank_cmd(host_cmd_e'(7), 0));
    issue(blank_cmd(HOST_CMD_NOP, 0));
    cmd = start_cmd(2, 0);
    cmd.antenna = 1'b1;
    issue(cmd);
    compare_outputs("refusals");
    check_status("refusals");

    // Settings and antenna moves
    cmd = start_cmd(5 % NUM_CHANNELS, 1);
    cmd.antenna = 1'b0;
    issue(cmd);
    cmd = blank_cmd(HOST_CMD_LOOP, 5 % NUM_CHANNELS);
    cmd.loop_cfg = loop_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    issue(cmd);
    cmd = blank_cmd(HOST_CMD_MOVE, 5 % NUM_CHANNELS);
    cmd.move_sample = sample_now + SAMPLE_N_W'(MOVE_MIN_AHEAD);
    issue(cmd);
    cmd.move_sample = sample_now + SAMPLE_N_W'(MOVE_MIN_AHEAD - 1);
    issue(cmd);
    cmd.move_sample = sample_now + SAMPLE_N_W'(256);
    issue(cmd);
    cmd.move_sample = sample_now + SAMPLE_N_W'(255);
    issue(cmd);
    cmd.move_sample = sample_now - SAMPLE_N_W'(10);
    issue(cmd);
    compare_outputs("settings and moves");

    // Loss without and with reacquisition, and stale events
    model_reset();
    do_reset();
    issue(start_cmd(0, 0));
    issue(start_cmd(1, 1));
    compare_outputs("loss setup");
    send_loss(0, model_gen[0] - 1'b1);
    send_loss(1, model_gen[1] + 1'b1);
    send_loss(2, model_gen[2]);
    wait_idle();
    check(lane_seen.size() == 0 && loop_seen.size() == 0, "stale loss events produced commands");
    check_status("stale loss");
    send_loss(0, model_gen[0]);
    send_loss(1, model_gen[1]);
    wait_idle();
    released = '{default: 0};
    released[0] = 1;
    check_releases(released, "single loss");
    model_reacq_pending[1] = 1;
    check_status("single loss");
    send_loss(0, model_gen[0]);
    send_loss(1, model_gen[1]);
    wait_idle();
    check(lane_seen.size() == 0, "loss on a released or pending channel produced commands");
    issue(blank_cmd(HOST_CMD_STOP, 1));
    compare_outputs("stop clears reacquisition");
    check_status("stop clears reacquisition");

    // Every channel loses lock at once
    for (int round = 0; round < 3; round++) begin
      model_reset();
      do_reset();
      lane_ready_pct = (round == 1) ? 20 : 90;
      reacq_total = 0;
      release_total = 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        bit reacquire;
        reacquire = (round == 2) ? 1'b0 : 1'($urandom_range(1));
        issue(start_cmd(ch, reacquire));
      end
      compare_outputs($sformatf("mass loss %0d setup", round));
      for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) begin
        send_loss(ch, model_gen[ch]);
        if (ch % 3 == 0) send_loss(ch, model_gen[ch] - 1'b1);
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) send_loss(ch, model_gen[ch]);
      wait_idle();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        released[ch] = !model_reacquire[ch];
        model_reacq_pending[ch] = model_reacquire[ch];
        if (model_reacquire[ch]) reacq_total++;
        else release_total++;
      end
      check_releases(released, $sformatf("mass loss %0d", round));
      check_status($sformatf("mass loss %0d", round));
      $display("mass loss %0d: %0d pending reacquisition, %0d released", round, reacq_total, release_total);
    end
    lane_ready_pct = 70;

    // Host stop racing a loss event on the same channel
    for (int offset = -2; offset <= 6; offset++) begin
      int   ch;
      gen_t gen_before;
      int   stops;
      bit   ordered;
      model_reset();
      do_reset();
      ch = 3 % NUM_CHANNELS;
      issue(start_cmd(ch, 0));
      compare_outputs("race setup");
      gen_before = model_gen[ch];
      fork
        begin
          repeat (2 + ((offset < 0) ? -offset : 0)) @(posedge clk);
          send_cmd(blank_cmd(HOST_CMD_STOP, ch));
        end
        begin
          repeat (2 + ((offset > 0) ? offset : 0)) @(posedge clk);
          send_loss(ch, gen_before);
        end
      join
      wait_idle();
      stops   = lane_seen.size();
      ordered = (loop_seen.size() == stops) && (stops == 1 || stops == 2);
      for (int k = 0; k < lane_seen.size() && ordered; k++) begin
        ordered = (lane_seen[k].gen == gen_before + gen_t'(k + 1)) && (lane_seen[k].payload.op == CMD_STOP);
      end
      check(ordered, $sformatf("race at offset %0d: %0d stops out of order", offset, stops));
      check(dut.gen[ch] == gen_before + gen_t'(stops) && !status.active[ch], $sformatf(
            "race at offset %0d: final state", offset));
      $display("race at offset %0d: %0d stop(s)", offset, stops);
      lane_seen.delete();
      loop_seen.delete();
    end

    // Reset with commands in the pipeline, then a command right after it
    model_reset();
    do_reset();
    lane_ready_pct = 0;
    for (int k = 0; k < 3; k++) send_cmd(start_cmd(k, 0));
    repeat (10) @(posedge clk);
    check(status.cmd_busy, "commands in flight before the reset");
    model_reset();
    lane_ready_pct = 100;
    do_reset();
    issue(start_cmd(0, 0));
    compare_outputs("reset in mid-traffic");
    check(dut.gen[1] == '0 && !status.active[1], "reset clears a channel whose start was in flight");

    // Commands overlap in the pipeline
    model_reset();
    do_reset();
    lane_ready_pct = 100;
    loop_ready_pct = 100;
    repeat (10) @(posedge clk);
    send_cmd(blank_cmd(HOST_CMD_STOP, 0));
    first_accept = cycle_count;
    for (int k = 1; k < 4; k++) send_cmd(blank_cmd(HOST_CMD_STOP, k % NUM_CHANNELS));
    check(cycle_count - first_accept <= 4, $sformatf("four commands took %0d cycles", cycle_count - first_accept));
    wait_idle();
    check(lane_seen.size() == 4, "overlapped commands");
    lane_seen.delete();
    loop_seen.delete();

    $display("tb_mgr_control: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
