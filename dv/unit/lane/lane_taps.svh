// Tap arithmetic on random samples and a clean signal

if (1) begin : lane_taps
  bit selected = kg_tb_test_pkg::picked("lane_taps");

  localparam int CLEAN_CHANNEL = 3;

  initial if (selected) begin
    longint apply;
    longint run_end;
    lane_cmd_t start;
    int clean_count;

    watchdog_limit = 3_000_000;
    start_harness();

    // Start fast channels on random samples
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (ch == CLEAN_CHANNEL) continue;
      if (NUM_LANES > 2 && ch % 3 != 0) continue;
      apply = current_sample + START_LEAD;
      start = start_payload(
          $urandom_range(
              PRIMARY_LEN - 1
          ),
          $urandom(),
          $urandom_range(
              SECONDARY_LEN - 1
          ),
          $urandom_range(
              400000
          ) - 200000,
          32'($urandom_range(
              MAX_CODE_RATE, MAX_CODE_RATE / 4
          )),
          $urandom_range(
              NUM_ANTENNAS - 1
          ),
          $urandom_range(
              1)
      );
      send_cmd(ch, 1, apply, start);
    end
    $display("random-sample channels started at %0d", apply);

    // Start the clean channel a few chips before its epoch
    source_kind[0] = SOURCE_CLEAN;
    apply = current_sample + START_LEAD;
    start = start_payload(PRIMARY_LEN - 30, $urandom(), 1799, 104_971, CODE_RATE_NOMINAL, 0, 1'b1);
    start.nco.subc_ofs = '0;
    start.code_spacing = 8'd64;
    start.subc_spacing = 8'd32;
    clean_carr = {start.nco.carr_cycles, start.nco.carr_phase};
    clean_carr_rate = start.nco.carr_rate;
    clean_frac = start.nco.code_frac;
    clean_code_rate = start.nco.code_rate;
    clean_chip = int'(start.nco.chip_idx);
    clean_sec = int'(start.nco.sec_idx);
    clean_symbol = 1;
    clean_data_code = start.data_code;
    clean_pilot_code = start.pilot_code;
    clean_sec_code = start.sec_code;
    clean_start = apply;
    send_cmd(CLEAN_CHANNEL, 9, apply, start);
    $display("clean channel %0d started at %0d", CLEAN_CHANNEL, apply);

    // Retune random channels now and then
    run_end = current_sample + 3 * SAMPLES_PER_CHIP * CHIPS_PER_MS / 2;
    while (current_sample < run_end) begin
      int ch;
      ch = 3 * $urandom_range(CHANNELS / 3 - 1);
      if (ch != CLEAN_CHANNEL && chan[ch].active) begin
        send_loop(
            ch, 1, current_sample + 3, loop_payload(
            $urandom_range(400000) - 200000, 32'($urandom_range(MAX_CODE_RATE, MAX_CODE_RATE / 4)), 0, $urandom_range(1)
            ));
      end
      repeat (500) @(posedge clk);
      if (current_sample % 4000 < 70) $display("sample %0d, %0d dumps compared", current_sample, dumps_compared);
    end

    // Check the clean channel's labels and prompts against the generator
    clean_count = 0;
    wait_sample(current_sample + 4);
    repeat (200) @(posedge clk);
    finish_clean(clean_count);
    check(clean_count >= 2, $sformatf("clean channel gave %0d dumps", clean_count));
    finish_harness("lane_taps");
  end

  task automatic finish_clean(inout int count);
    foreach (all_seen[i]) begin
      model_dump_t d;
      longint pi;
      longint pq;
      if (int'(all_seen[i].ev.lane) * 8 + int'(all_seen[i].ev.slot) != CLEAN_CHANNEL) continue;
      d.ev = all_seen[i].ev;
      for (int t = 0; t < TAPS; t++) begin
        d.tap_i[t] = longint'(all_seen[i].taps[t].i);
        d.tap_q[t] = longint'(all_seen[i].taps[t].q);
      end
      pi = d.tap_i[TAP_PILOT_P];
      pq = d.tap_q[TAP_PILOT_P];
      count++;
      $display("clean dump: %s pilot %0d %0d data %0d %0d", event_text(d.ev), pi, pq, d.tap_i[TAP_DATA_P],
               d.tap_q[TAP_DATA_P]);
      if (d.ev.epoch) begin
        longint epoch_sample;
        int closed_sec;
        epoch_sample = clean_epochs.pop_front();
        closed_sec   = clean_epoch_sec.pop_front();
        check(longint'(d.ev.sample) == epoch_sample, $sformatf(
              "epoch dump at %0d, generator epoch at %0d", d.ev.sample, epoch_sample));
        check(int'(d.ev.sec_idx) == closed_sec, $sformatf(
              "epoch dump sec_idx %0d, generator %0d", d.ev.sec_idx, closed_sec));
        check(d.ev.sec_chip == secondary_bit(clean_sec_code, closed_sec), "epoch dump sec_chip");
        check(d.ev.ms_idx == 4'd9, "epoch dump ms_idx");
      end
      // The pilot prompt carries the secondary chip on the in-phase axis
      if (d.ev.sample - clean_start > 400) begin
        longint signed_i;
        signed_i = d.ev.sec_chip ? -pi : pi;
        check(signed_i > 0 && signed_i > 4 * (pq < 0 ? -pq : pq), $sformatf(
              "clean pilot prompt %0d %0d not on the in-phase axis", pi, pq));
        check(
            (d.tap_i[TAP_DATA_P] < 0 ? -d.tap_i[TAP_DATA_P] : d.tap_i[TAP_DATA_P]) >
                  2 * (d.tap_q[TAP_DATA_P] < 0 ? -d.tap_q[TAP_DATA_P] : d.tap_q[TAP_DATA_P]),
            "clean data prompt not on the in-phase axis");
      end
    end
  endtask
end
