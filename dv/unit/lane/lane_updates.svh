// Update ordering, generations and reset

if (1) begin : lane_updates
  bit selected = kg_tb_test_pkg::picked("lane_updates");

  function automatic int pick(int index);
    return (index * 7 + 2) % CHANNELS;
  endfunction

  initial if (selected) begin
    lane_cmd_t start;
    lane_cmd_t command;
    loop_update_t update;
    longint when;
    int ch;

    watchdog_limit = 3_000_000;
    start_harness();

    // Run six channels
    for (int i = 0; i < 6; i++) begin
      start = start_payload(
          $urandom_range(
              PRIMARY_LEN - 1
          ),
          $urandom(),
          $urandom_range(
              SECONDARY_LEN - 1
          ),
          $urandom_range(
              2_000_000
          ) - 1_000_000,
          32'($urandom_range(
              MAX_CODE_RATE, MAX_CODE_RATE / 2
          )),
          i % NUM_ANTENNAS,
          1'b1
      );
      send_cmd(pick(i), 10 + i, current_sample + START_LEAD, start);
    end
    wait_sample(current_sample + START_LEAD + 5);

    // A loop update of an old generation is discarded
    ch   = pick(0);
    when = current_sample + 20;
    send_loop(ch, 9, when, loop_payload(12345, MAX_CODE_RATE / 3, 0, 1'b0));
    wait_sample(when - 4);
    capture_at(when + 1);
    check(got_capture[ch].nco.carr_rate != 12345, "stale loop update changed the carrier rate");
    check(lane_status[ch/8].stale_count == 1, "stale loop update not counted");
    $display("stale update discarded on channel %0d", ch);

    // A restart and a loop update of the new generation on one sample: the command goes first
    ch = pick(1);
    when = current_sample + START_LEAD + 10;
    start = start_payload(500, 32'h1234_5678, 77, 5000, MAX_CODE_RATE / 2, 0, 1'b0);
    send_cmd(ch, 21, when, start);
    update = loop_payload(-7777, MAX_CODE_RATE / 5, 3, 1'b1);
    send_loop(ch, 21, when, update);

    // A restart and a loop update of the old generation on one sample: the update is stale
    ch = pick(2);
    send_cmd(ch, 30, when, start_payload(9000, 32'h0, 1000, -5000, MAX_CODE_RATE / 4, 0, 1'b1));
    send_loop(ch, 12, when, loop_payload(4444, MAX_CODE_RATE / 6, 0, 1'b0));
    wait_sample(when - 3);
    capture_at(when);
    ch = pick(1);
    check(
        got_capture[ch].gen == 21 && got_capture[ch].nco.carr_rate == -7777 && got_capture[ch].nco.chip_idx == 500 &&
              got_capture[ch].nco.code_frac == 32'h1234_5678 && got_capture[ch].nco.sec_idx == 80 &&
              got_capture[ch].status == update.status,
        "loop update of the new generation did not follow the restart");
    ch = pick(2);
    check(got_capture[ch].gen == 30 && got_capture[ch].nco.carr_rate == -5000, "old-generation update was not stale");
    check(lane_status[ch/8].stale_count == ((pick(0) / 8 == ch / 8) ? 2 : 1), "stale count after the restart");
    $display("command-first ordering checked");

    // An antenna move far ahead does not hold back loop updates behind it
    ch = pick(3);
    when = current_sample + 400;
    command = '0;
    command.op = CMD_MOVE;
    command.antenna = ANTENNA_W'((chan[ch].antenna + 1) % NUM_ANTENNAS);
    send_cmd(ch, 13, when, command);
    for (int i = 0; i < 3; i++) begin
      longint apply;
      apply = current_sample + 10;
      send_loop(ch, 13, apply, loop_payload(1000 * (i + 1), MAX_CODE_RATE / (3 + i), 0, 1'b1));
      wait_sample(apply - 3);
      capture_at(apply);
      check(got_capture[ch].nco.carr_rate == 1000 * (i + 1), $sformatf("loop update %0d held back by the move", i));
      check(lane_status[ch/8].late_count == 0, "loop update behind a move was late");
    end
    wait_sample(when - 3);
    capture_at(when);
    check(got_capture[ch].antenna == command.antenna, "move did not change the antenna");
    $display("antenna move checked");

    // Accept one loop update in the last on-time cycle of its slot and one a cycle after it
    begin
      int on_time;
      int one_late;
      int late_before;
      int late_after;
      on_time  = pick(5);
      one_late = pick(0);
      late_before = 0;
      for (int l = 0; l < NUM_LANES; l++) late_before += int'(lane_status[l].late_count);
      when = current_sample + 10;
      wait_sample(when);
      repeat (on_time % 8 - 1) @(posedge clk);
      send_loop(on_time, 15, when, loop_payload(2222, MAX_CODE_RATE, 0, 1'b1));
      wait_sample(when + 2);
      repeat (one_late % 8) @(posedge clk);
      send_loop(one_late, 10, when + 2, loop_payload(3333, MAX_CODE_RATE - MAX_CODE_RATE / 8, 0, 1'b1));
      capture_at(when + 5);
      late_after = 0;
      for (int l = 0; l < NUM_LANES; l++) late_after += int'(lane_status[l].late_count);
      check(got_capture[on_time].nco.carr_rate == 2222, "loop update in the last on-time cycle not applied");
      check(got_capture[one_late].nco.carr_rate == 3333, "loop update a cycle after its slot not applied");
      check(late_after == late_before + 1, $sformatf("%0d late updates at the slot boundary, expected 1",
                                                     late_after - late_before));
      $display("slot boundary acceptance checked on channels %0d and %0d", on_time, one_late);
    end

    // A late stop is counted and stops the channel
    ch = pick(4);
    command = '0;
    command.op = CMD_STOP;
    send_cmd(ch, 14, current_sample - 3, command);
    wait_sample(current_sample + 6);
    capture_at(current_sample + 3);
    check(!got_capture[ch].active, "late stop did not stop the channel");
    check(lane_status[ch/8].late_count >= 1, "late stop not counted");

    // Dumps keep flowing, then reset in mid-traffic
    wait_sample(current_sample + 20000);
    $display("%0d dumps compared before reset", dumps_compared);
    check(dumps_compared > 2, "too few dumps before reset");
    reset_harness();
    repeat (50) @(posedge clk);
    check(!dump_events.valid, "dump event after reset");

    // Start again after reset
    for (int i = 0; i < 2; i++) begin
      start = start_payload(1020 - i, 32'h0, 5, 0, MAX_CODE_RATE, 0, 1'b1);
      send_cmd(pick(i), 40 + i, current_sample + START_LEAD, start);
    end
    wait_sample(current_sample + START_LEAD + 200);
    finish_harness("lane_updates");
  end
end
