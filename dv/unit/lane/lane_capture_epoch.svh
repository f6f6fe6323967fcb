// Capture on a code-epoch sample

if (1) begin : lane_capture_epoch
  bit selected = kg_tb_test_pkg::picked("lane_capture_epoch");

  localparam int CHANNEL = 12 % CHANNELS;

  initial if (selected) begin
    lane_cmd_t start;
    longint apply;
    longint epoch;
    longint steps;
    bit found;

    watchdog_limit = 2_000_000;
    start_harness();

    // Start a channel two chips before its epoch and work out the epoch sample
    apply = current_sample + START_LEAD;
    start = start_payload(PRIMARY_LEN - 2, 32'h9000_0000, 1799, 33333, MAX_CODE_RATE / 3, 0, 1'b0);
    steps = ((64'd2 << 32) - 64'h9000_0000 + longint'(start.nco.code_rate) - 1) / longint'(start.nco.code_rate);
    epoch = apply + steps;
    send_cmd(CHANNEL, 3, apply, start);
    $display("channel %0d starts at %0d, epoch expected at %0d", CHANNEL, apply, epoch);

    // Capture the epoch sample itself
    wait_sample(epoch - 4);
    capture_at(epoch);
    check(
        got_capture[CHANNEL].nco.chip_idx == 0 && got_capture[CHANNEL].nco.ms_idx == 0 &&
              got_capture[CHANNEL].nco.sec_idx == 11'd0,
        $sformatf(
        "capture on the epoch: chip %0d ms %0d sec %0d",
        got_capture[CHANNEL].nco.chip_idx,
        got_capture[CHANNEL].nco.ms_idx,
        got_capture[CHANNEL].nco.sec_idx
        ));
    repeat (100) @(posedge clk);
    found = 0;
    foreach (all_seen[i]) begin
      if (longint'(all_seen[i].ev.sample) == epoch && all_seen[i].ev.epoch) begin
        found = 1;
        check(all_seen[i].ev.sec_idx == 11'd1799 && all_seen[i].ev.ms_idx == 4'd9, "epoch dump labels");
      end
    end
    check(found, $sformatf("no epoch dump labelled with the captured sample %0d", epoch));
    finish_harness("lane_capture_epoch");
  end
end
