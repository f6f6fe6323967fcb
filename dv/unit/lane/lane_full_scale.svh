// Full-scale 10 ms dump with worst-case samples

if (1) begin : lane_full_scale
  bit selected = kg_tb_test_pkg::picked("lane_full_scale");

  localparam int CHANNEL = 5;
  localparam longint INTERVAL = longint'(SAMPLES_PER_CHIP) * PRIMARY_LEN;

  initial if (selected) begin
    lane_cmd_t start;
    longint apply;
    int worst;
    int best;
    longint peak;
    int full_dumps;

    watchdog_limit = 64'd5_000_000 + INTERVAL * CYCLES_PER_SAMPLE;
    start_harness();

    // Pick the table entry with the largest weighted QMBOC gain
    best  = -1;
    worst = 0;
    for (int k = 0; k < 32; k++) begin
      int gain;
      if (FULL_QMBOC)
        gain = (3 * lut_cos[k] - 8 * lut_sin[k] < 0 ? 8 * lut_sin[k] - 3 * lut_cos[k] : 3 * lut_cos[k] - 8 * lut_sin[k]) +
               (3 * lut_sin[k] + 8 * lut_cos[k] < 0 ? -(3 * lut_sin[k] + 8 * lut_cos[k]) : 3 * lut_sin[k] + 8 * lut_cos[k]);
      else gain = (lut_cos[k] < 0 ? -lut_cos[k] : lut_cos[k]) + (lut_sin[k] < 0 ? -lut_sin[k] : lut_sin[k]);
      if (gain > best) begin
        best  = gain;
        worst = k;
      end
    end
    $display("worst carrier entry %0d, gain %0d per unit sample", worst, best);

    // Start one channel a few chips before its epoch with a frozen carrier
    apply = current_sample + START_LEAD;
    start = start_payload(PRIMARY_LEN - 3, 32'h8000_0000, 17, 0, CODE_RATE_NOMINAL, 0, 1'b0);
    start.nco.carr_phase = {5'(worst), 27'h0ab_cdef};
    worst_carr_index = worst;
    worst_frac = start.nco.code_frac;
    worst_code_rate = start.nco.code_rate;
    worst_chip = int'(start.nco.chip_idx);
    worst_subc_ofs = start.nco.subc_ofs;
    worst_pilot_code = start.pilot_code;
    worst_start = apply;
    for (int a = 0; a < NUM_ANTENNAS; a++) source_kind[a] = SOURCE_WORST;
    send_cmd(CHANNEL, 1, apply, start);
    $display("channel %0d starts at %0d, full interval of %0d samples follows", CHANNEL, apply, INTERVAL);

    // Run through one full code period
    while (current_sample < apply + INTERVAL + 200) begin
      repeat (100_000) @(posedge clk);
      $display("sample %0d", current_sample);
    end

    // The full interval must reach near the bound without wrapping
    full_dumps = 0;
    peak = 0;
    foreach (all_seen[i]) begin
      if (all_seen[i].ev.epoch && longint'(all_seen[i].ev.sample) > apply + INTERVAL / 2) begin
        longint value;
        value = longint'(all_seen[i].taps[FULL_QMBOC?NUM_TAPS-1 : TAP_PILOT_P].i);
        if (value < 0) value = -value;
        if (value > peak) peak = value;
        full_dumps++;
      end
    end
    $display("largest full-interval tap %0d (bound %0d)", peak, 64'sd2147483647);
    check(full_dumps == 1, $sformatf("%0d full-interval dumps, expected 1", full_dumps));
    check(peak > INTERVAL * 31 * best / 2, $sformatf("full-interval tap %0d is far below full scale", peak));
    finish_harness("lane_full_scale");
  end
end
