// NCO phase against the sum of programmed rates

if (1) begin : lane_nco_sum
  bit selected = kg_tb_test_pkg::picked("lane_nco_sum");

  localparam int TRACKED = 6;

  typedef struct {
    longint       apply;
    bit           start;
    lane_cmd_t    cmd;
    loop_update_t upd;
  } change_t;

  change_t history[CHANNELS][$];
  int tracked[TRACKED];

  // Phase at sample s with every change applied on its own sample
  task automatic check_truth(input int ch, input longint s);
    bit [63:0] carr;
    int carr_rate;
    bit [31:0] frac;
    bit [31:0] code_rate;
    int chip;
    int ms;
    int sec;
    int next;
    next = 0;
    for (longint n = history[ch][0].apply; n < s; n++) begin
      while (next < history[ch].size() && history[ch][next].apply == n) begin
        change_t c = history[ch][next];
        if (c.start) begin
          carr = {c.cmd.nco.carr_cycles, c.cmd.nco.carr_phase};
          carr_rate = c.cmd.nco.carr_rate;
          frac = c.cmd.nco.code_frac;
          code_rate = c.cmd.nco.code_rate;
          chip = int'(c.cmd.nco.chip_idx);
          ms = int'(c.cmd.nco.ms_idx);
          sec = int'(c.cmd.nco.sec_idx);
        end else begin
          carr_rate = c.upd.carr_rate;
          code_rate = c.upd.code_rate;
          sec = (sec + int'(c.upd.sec_adjust)) % SECONDARY_LEN;
        end
        next++;
      end
      carr = carr + 64'(longint'(carr_rate));
      if (33'(frac) + 33'(code_rate) > 33'hffff_ffff) begin
        chip = chip + 1;
        if (chip == PRIMARY_LEN) begin
          chip = 0;
          sec  = (sec + 1) % SECONDARY_LEN;
        end
        ms = chip / CHIPS_PER_MS;
      end
      frac = frac + code_rate;
    end
    while (next < history[ch].size() && history[ch][next].apply == s) begin
      if (!history[ch][next].start) begin
        carr_rate = history[ch][next].upd.carr_rate;
        code_rate = history[ch][next].upd.code_rate;
        sec = (sec + int'(history[ch][next].upd.sec_adjust)) % SECONDARY_LEN;
      end
      next++;
    end
    check({got_capture[ch].nco.carr_cycles, got_capture[ch].nco.carr_phase} == carr, $sformatf(
          "channel %0d carrier phase at %0d: %h, sum of rates %h",
          ch,
          s,
          {
            got_capture[ch].nco.carr_cycles, got_capture[ch].nco.carr_phase
          },
          carr
          ));
    check(
        got_capture[ch].nco.code_frac == frac && int'(got_capture[ch].nco.chip_idx) == chip &&
              int'(got_capture[ch].nco.ms_idx) == ms && int'(got_capture[ch].nco.sec_idx) == sec,
        $sformatf(
        "channel %0d code phase at %0d: %0d/%0d/%0d %h, sum of rates %0d/%0d/%0d %h",
        ch,
        s,
        got_capture[ch].nco.chip_idx,
        got_capture[ch].nco.ms_idx,
        got_capture[ch].nco.sec_idx,
        got_capture[ch].nco.code_frac,
        chip,
        ms,
        sec,
        frac
        ));
    check(got_capture[ch].nco.carr_rate == carr_rate && got_capture[ch].nco.code_rate == code_rate, $sformatf(
          "channel %0d rates at %0d", ch, s));
  endtask

  task automatic capture_and_check(input longint s);
    capture_at(s);
    for (int i = 0; i < TRACKED; i++) check_truth(tracked[i], s);
    $display("capture at %0d checked against the sum of rates", s);
  endtask

  task automatic start_tracked(input int ch, input longint apply);
    change_t c;
    c.apply = apply;
    c.start = 1;
    c.cmd = start_payload(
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
            MAX_CODE_RATE, MAX_CODE_RATE / 8
        )),
        0,
        1'b0
    );
    send_cmd(ch, 4, apply, c.cmd);
    history[ch].push_back(c);
  endtask

  task automatic retune(input int ch, input longint apply, input int carr_step, input int code_step, input int adjust);
    change_t c;
    int carr_rate;
    bit [31:0] code_rate;
    carr_rate = chan[ch].carr_rate;
    code_rate = chan[ch].code_rate;
    foreach (history[ch][i]) begin
      if (history[ch][i].start) begin
        carr_rate = history[ch][i].cmd.nco.carr_rate;
        code_rate = history[ch][i].cmd.nco.code_rate;
      end else begin
        carr_rate = history[ch][i].upd.carr_rate;
        code_rate = history[ch][i].upd.code_rate;
      end
    end
    c.apply = apply;
    c.start = 0;
    c.upd   = loop_payload(carr_rate + carr_step, code_rate + 32'(code_step), adjust, 1'b0);
    send_loop(ch, 4, apply, c.upd);
    history[ch].push_back(c);
  endtask

  initial if (selected) begin
    longint base;
    longint when;

    watchdog_limit = 2_000_000;
    start_harness();
    for (int i = 0; i < TRACKED; i++) tracked[i] = (i * 8 + i * 3) % CHANNELS;

    // Start the tracked channels on time
    for (int i = 0; i < TRACKED; i++) start_tracked(tracked[i], current_sample + START_LEAD);
    base = current_sample + START_LEAD + 10;
    wait_sample(base);
    $display("tracked channels running from %0d", base);

    // Change rates on time, several times per channel
    for (int round = 0; round < 4; round++) begin
      when = current_sample + 30;
      for (int i = 0; i < TRACKED; i++) begin
        retune(tracked[i], when + i, $urandom_range(200_000) - 100_000, $urandom_range(20_000) - 10_000,
               (round == 2 && i == 1) ? 1000 : 0);
      end
      if (round == 2) loose[tracked[1]] = 1;
      wait_sample(when + 40);
      capture_and_check(current_sample + 3);
    end

    // Force late loop updates with a large carrier change and a small code change
    for (int i = 0; i < 3; i++) begin
      retune(tracked[i], current_sample - 2 - i * 12, 3_000_000 - i * 2_500_000, 7 - 9 * i, 0);
      $display("late loop update for channel %0d", tracked[i]);
    end
    wait_sample(current_sample + 10);
    capture_and_check(current_sample + 3);
    check(late_pulses == 3, $sformatf("%0d late_update_event pulses, expected 3", late_pulses));

    // Force a late START
    loose[tracked[4]] = 1;
    start_tracked(tracked[4], current_sample - 7);
    wait_sample(current_sample + 10);
    capture_and_check(current_sample + 3);

    // Carry a late START's correction across a code epoch
    begin
      change_t c;
      loose[tracked[3]] = 1;
      c.apply = current_sample - 7;
      c.start = 1;
      c.cmd = start_payload(PRIMARY_LEN - 1, 32'hf000_0000, SECONDARY_LEN - 1, 777, MAX_CODE_RATE / 2, 0, 1'b0);
      send_cmd(tracked[3], 4, c.apply, c.cmd);
      history[tracked[3]].push_back(c);
    end

    // Borrow a late loop update's correction back across a code epoch
    begin
      change_t c;
      longint  start_sample;
      loose[tracked[5]] = 1;
      start_sample = current_sample + START_LEAD;
      c.apply = start_sample;
      c.start = 1;
      c.cmd = start_payload(PRIMARY_LEN - 1, 32'h8000_0000, SECONDARY_LEN - 1, -777, MAX_CODE_RATE, 0, 1'b0);
      send_cmd(tracked[5], 4, c.apply, c.cmd);
      history[tracked[5]].push_back(c);
      wait_sample(start_sample + 5);
      retune(tracked[5], start_sample + 1, 0, (1 << 24) - MAX_CODE_RATE, 0);
    end
    wait_sample(current_sample + 10);
    capture_and_check(current_sample + 3);
    check(
        got_capture[tracked[5]].nco.sec_idx == 11'd1799 && got_capture[tracked[5]].nco.ms_idx == 4'd9 &&
              int'(got_capture[tracked[5]].nco.chip_idx) == PRIMARY_LEN - 1,
        "late correction did not borrow across the epoch");
    check(got_capture[tracked[3]].nco.sec_idx == 11'd0, "late START did not carry across the epoch");

    // Keep going past more changes
    for (int round = 0; round < 2; round++) begin
      when = current_sample + 30;
      for (int i = 0; i < TRACKED; i++) retune(tracked[i], when + 2 * i, $urandom_range(200_000) - 100_000, 0, 0);
      wait_sample(when + 200);
      capture_and_check(current_sample + 3);
    end
    finish_harness("lane_nco_sum");
  end
end
