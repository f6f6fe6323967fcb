// STOP on time and late MOVE

if (1) begin : lane_stop_move
  bit selected = kg_tb_test_pkg::picked("lane_stop_move");

  localparam int STOP_AT = 1;
  localparam int STOP_BEFORE = 10;
  localparam int MOVED_NEAR = 3;
  localparam int MOVED_FAR = 12;
  localparam int UNMOVED = 5;
  localparam int CARRIES = 40;

  // Count the dumps of one channel and generation, and the latest dump sample
  function automatic int dumps_of(input int ch, input int gen, output longint last);
    int count = 0;
    last = -1;
    foreach (all_seen[i]) begin
      if (int'(all_seen[i].ev.lane) * 8 + int'(all_seen[i].ev.slot) == ch && int'(all_seen[i].ev.gen) == gen) begin
        count++;
        if (longint'(all_seen[i].ev.sample) > last) last = longint'(all_seen[i].ev.sample);
      end
    end
    return count;
  endfunction

  function automatic int late_total();
    int total = 0;
    for (int l = 0; l < NUM_LANES; l++) total += int'(lane_status[l].late_count);
    return total;
  endfunction

  initial if (selected) begin
    lane_cmd_t start;
    lane_cmd_t command;
    longint first;
    longint boundary;
    longint last;
    longint when;
    int late_before;
    int pulses_before;
    int count;
    int moved_antenna;
    int channels[5];
    int ch;

    watchdog_limit = 2_000_000;
    start_harness();
    channels = '{STOP_AT, STOP_BEFORE, MOVED_NEAR, MOVED_FAR, UNMOVED};

    // Start five channels with one NCO, CARRIES chips short of a millisecond boundary
    start = start_payload(1023 - CARRIES, $urandom(), $urandom_range(SECONDARY_LEN - 1), $urandom_range(
                          2_000_000) - 1_000_000, MAX_CODE_RATE / 2, 0, 1'b1);
    first = current_sample + 4 * START_LEAD;
    foreach (channels[i]) send_cmd(channels[i], 20 + i, first, start);

    // Find the first dump sample from the code phase alone
    boundary = first + (longint'(CARRIES) * 64'h1_0000_0000 - longint'(start.nco.code_frac) +
                        longint'(MAX_CODE_RATE / 2) - 1) / longint'(MAX_CODE_RATE / 2);
    $display("channels start at %0d, first boundary dump at %0d", first, boundary);

    // Stop one channel on the boundary dump sample and one a sample earlier
    late_before = late_total();
    pulses_before = late_pulses;
    command = '0;
    command.op = CMD_STOP;
    send_cmd(STOP_AT, 40, boundary, command);
    send_cmd(STOP_BEFORE, 41, boundary - 1, command);
    check(current_sample < boundary - 20, "stops sent too close to their apply sample");
    wait_sample(boundary - 3);
    capture_at(boundary);
    check(!got_capture[STOP_AT].active && got_capture[STOP_AT].gen == 40, "stop on time did not apply at its sample");
    check(!got_capture[STOP_BEFORE].active && got_capture[STOP_BEFORE].gen == 41,
          "earlier stop did not apply at its sample");
    check(got_capture[UNMOVED].active, "running channel stopped");
    wait_sample(boundary + 40);
    check(late_total() == late_before && late_pulses == pulses_before, "stop on time counted as late");

    // The last sample before the stop ends an interval, the one before does not
    count = dumps_of(STOP_AT, 20, last);
    check(count == 1 && last == boundary, $sformatf("channel stopped at the boundary gave %0d dumps, last at %0d",
                                                    count, last));
    count = dumps_of(STOP_BEFORE, 21, last);
    check(count == 0, $sformatf("channel stopped before the boundary gave %0d dumps", count));
    count = dumps_of(UNMOVED, 24, last);
    check(count == 1 && last == boundary, $sformatf("running channel gave %0d dumps, last at %0d", count, last));
    $display("stops on time checked at sample %0d", boundary);

    // Move two channels late, by two samples and by more than the lateness limit
    moved_antenna = (NUM_ANTENNAS > 1) ? 1 : 0;
    command = '0;
    command.op = CMD_MOVE;
    command.antenna = ANTENNA_W'(moved_antenna);
    wait_sample(first + 400 + 2 * 255);
    late_before = late_total();
    pulses_before = late_pulses;
    send_cmd(MOVED_NEAR, 50, current_sample - 2, command);
    send_cmd(MOVED_FAR, 51, current_sample - 300, command);
    when = current_sample + 10;
    wait_sample(when - 3);
    capture_at(when);
    check(late_total() == late_before + 2, $sformatf("%0d late moves counted, expected 2", late_total() - late_before));
    check(late_pulses == pulses_before + 2, $sformatf("%0d late pulses, expected 2", late_pulses - pulses_before));
    foreach (channels[i]) begin
      if (channels[i] == MOVED_NEAR || channels[i] == MOVED_FAR) begin
        ch = channels[i];
        check(got_capture[ch].active && got_capture[ch].antenna == ANTENNA_W'(moved_antenna) &&
                  got_capture[ch].gen == gen_t'(ch == MOVED_NEAR ? 50 : 51),
              $sformatf("late move on channel %0d did not apply", ch));

        // A late move gets no phase correction, so the channel keeps step with the unmoved one
        check(got_capture[ch].nco == got_capture[UNMOVED].nco, $sformatf(
              "late move corrected the phase of channel %0d: %p against %p", ch, got_capture[ch].nco,
              got_capture[UNMOVED].nco));
      end
    end
    $display("late moves checked at sample %0d", when);

    // Moved channels dump on the new antenna in step with the unmoved one
    wait_sample(when + 1023 * 16 + 100);
    count = dumps_of(UNMOVED, 24, last);
    check(count >= 2, $sformatf("running channel gave %0d dumps", count));
    check(dumps_of(MOVED_NEAR, 50, last) == count - 1 && dumps_of(MOVED_FAR, 51, last) == count - 1,
          "moved channels lost step with the running one");
    finish_harness("lane_stop_move");
  end
end
