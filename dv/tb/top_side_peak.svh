// Side-peak start of the double estimator

if (1) begin : top_side_peak
  bit selected = kg_tb_test_pkg::picked("top_side_peak");

  localparam int COUNT = 2;
  localparam int CHANNELS[COUNT] = '{3, 6};
  localparam int LOCK_COUNT = 5;
  localparam longint QUARTER = 64'sh4000_0000;
  localparam longint HALF = 64'sh8000_0000;
  localparam int SETTLE_MS = 30;
  localparam int FINAL_MS = 100;

  typedef struct {
    longint apply;
    int offset;
  } offset_step_t;

  int satellites[COUNT];
  offset_step_t offsets[COUNT][$];
  longint last_record[COUNT];
  int last_offset[COUNT];
  bit last_polarity[COUNT];
  int last_state[COUNT];
  int beyond[COUNT];
  int steps[COUNT];
  longint step_sample[COUNT];
  bit locked[COUNT];
  int meas_after_step[COUNT];
  real worst_code[COUNT];
  real final_code[COUNT];
  longint last_meas[COUNT];
  real worst_subcarrier[COUNT];

  function automatic int index_of(int channel);
    foreach (CHANNELS[i]) if (CHANNELS[i] == channel) return i;
    return -1;
  endfunction

  function automatic longint wrap32(longint value);
    longint low = value & 64'hFFFF_FFFF;
    return (low >= HALF) ? low - 2 * HALF : low;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Follow subc_ofs and polarity through every live record of the channels
  function automatic void scan();
    foreach (env.track_entries[e]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[e].entry);
      automatic int i = index_of(int'(record.channel));
      automatic longint sample = longint'({record.sample_hi, record.sample_lo});
      automatic longint offset = longint'(record.subc_ofs);
      automatic offset_step_t step;
      if (i < 0 || record.flags[FLAG_DISCARDED] || int'(record.gen) != env.expected_gen[CHANNELS[i]]) continue;
      if (sample <= last_record[i]) continue;

      // A step is the only jump of more than a quarter period
      if (last_record[i] >= 0 && magnitude(wrap32(offset - last_offset[i])) > QUARTER) begin
        automatic longint unstepped = wrap32(offset - HALF);
        steps[i]++;
        step_sample[i] = sample;
        $display("[%0d] channel %0d side-peak step on the dump at %0d: subc_ofs %0d to %0d, polarity %0d to %0d",
                 env.cycle, CHANNELS[i], sample, last_offset[i], offset, last_polarity[i],
                 record.flags[FLAG_POLARITY]);
        env.check(magnitude(unstepped) > QUARTER && beyond[i] == LOCK_COUNT - 1 && magnitude(
                  wrap32(unstepped - last_offset[i])) < QUARTER, $sformatf(
                  "channel %0d step from %0d after %0d dumps beyond a quarter period (limit %0d)",
                  CHANNELS[i],
                  unstepped,
                  beyond[i],
                  LOCK_COUNT
                  ));
        if (!(last_state[i] == TRACK_PULL_IN && record.track_state == TRACK_LOCKED)) begin
          env.check(record.flags[FLAG_POLARITY] != last_polarity[i], $sformatf(
                    "channel %0d polarity toggles on the step", CHANNELS[i]));
        end
        beyond[i] = 0;
      end else if (magnitude(offset) > QUARTER) begin
        beyond[i]++;
      end else begin
        beyond[i] = 0;
      end
      if (record.track_state == TRACK_LOCKED) locked[i] = 1'b1;
      step.apply  = sample + env.apply_delay;
      step.offset = int'(offset);
      offsets[i].push_back(step);
      last_record[i] = sample;
      last_offset[i] = int'(offset);
      last_polarity[i] = record.flags[FLAG_POLARITY];
      last_state[i] = int'(record.track_state);
    end
  endfunction

  function automatic int offset_at(int i, longint s, output bit on_boundary);
    int value = 0;
    on_boundary = 1'b0;
    for (int k = 0; k < offsets[i].size(); k++) begin
      if (offsets[i][k].apply <= s) value = offsets[i][k].offset;
      if (offsets[i][k].apply == s) on_boundary = 1'b1;
    end
    return value;
  endfunction

  // Measurement against the sum of rates, with the offset of the update in force
  function automatic void check_meas(meas_record_t record);
    automatic int i = index_of(int'(record.channel));
    automatic int channel = int'(record.channel);
    automatic longint sample = longint'({record.sample_hi, record.sample_lo});
    automatic kg_channel_model model = env.models[channel];
    automatic longint carrier = longint'({record.carr_cycles, record.carr_phase});
    automatic kg_code_state_t code;
    automatic chan_status_t status;
    automatic bit boundary;
    automatic int offset;
    automatic bit ok;
    automatic real code_error;
    automatic real subcarrier_error;

    if (!model.start_known) begin
      ok = model.solve_start(sample, carrier);
      env.check(ok && model.start_sample >= env.start_low[channel] && model.start_sample <= env.start_high[channel],
                $sformatf("channel %0d start sample %0d from its first measurement", channel, model.start_sample));
    end
    code = model.code_state(sample);
    status = model.status_at(sample);
    offset = offset_at(i, sample, boundary);
    ok = int'(record.chip_idx) == code.chip && record.code_frac == code.frac && int'(record.ms_idx) == code.ms &&
    int'(record.sec_idx) == code.sec && carrier == model.carrier(sample) &&
        record.carr_rate == model.carr_rate_at(sample) && record.code_rate == model.code_rate_at(sample) &&
        (boundary || int'(record.subc_ofs) == offset) && int'(record.track_state) == int'(status.state) &&
        record.flags[4:0] == {status.sec_sync, status.code_lock, status.fll_lock, status.pll_lock, status.polarity};
    if (!ok) begin
      env.check(1'b0, $sformatf(
                "channel %0d measurement at %0d: chip %0d frac %h sec %0d subc_ofs %0d (expected %0d %h %0d %0d)",
                channel,
                sample,
                record.chip_idx,
                record.code_frac,
                record.sec_idx,
                record.subc_ofs,
                code.chip,
                code.frac,
                code.sec,
                offset
                ));
    end else begin
      env.passed++;
    end

    // Subcarrier estimate against the generator once settled, the code estimate within a quarter period
    code_error = env.truth_error(channel, satellites[i], sample);
    subcarrier_error = code_error + real'(record.subc_ofs) / 4294967296.0;
    final_code[i] = code_error;
    last_meas[i] = sample;
    if (steps[i] > 0 && sample > step_sample[i] + longint'(SETTLE_MS) * SAMPLE_RATE_HZ / 1000) begin
      meas_after_step[i]++;
      if (code_error * code_error > worst_code[i] * worst_code[i]) worst_code[i] = code_error;
      if (subcarrier_error * subcarrier_error > worst_subcarrier[i] * worst_subcarrier[i]) begin
        worst_subcarrier[i] = subcarrier_error;
      end
      env.check(code_error < 0.25 && code_error > -0.25 && subcarrier_error < 0.1 && subcarrier_error > -0.1,
                $sformatf(
                "channel %0d at %0d: code %.4f and subcarrier %.4f chip from the generator",
                channel,
                sample,
                code_error,
                subcarrier_error
                ));
    end
  endfunction

  // Take measurements only once a later dump of the channel has been seen
  function automatic void take_measurements();
    int k = 0;
    while (k < env.meas_entries.size()) begin
      automatic meas_record_t record = meas_record_t'(env.meas_entries[k].entry);
      automatic int i = index_of(int'(record.channel));
      if (i < 0) begin
        env.check(1'b0, $sformatf("measurement of channel %0d", record.channel));
        env.meas_entries.delete(k);
      end else if (last_record[i] > longint'({record.sample_hi, record.sample_lo})) begin
        check_meas(record);
        env.meas_entries.delete(k);
      end else begin
        k++;
      end
    end
  endfunction

  // Check the tracking records; the measurements stay with this test because subc_ofs moves
  function automatic void take_records();
    while (env.track_entries.size() > 0) env.check_track(env.track_entries.pop_front(), 1'b0);
  endfunction

  // Start a channel half a chip off the generator's code phase, with its true secondary index
  task automatic start_off_peak(int i, real offset_chips, real dll_hz, real sll_hz);
    automatic longint n;
    automatic kg_truth_t truth;
    automatic kg_b1c_satellite sv = env.generator.satellites[satellites[i]];
    automatic real chips;
    automatic longint whole;
    automatic int sec;
    automatic real subc_slope = 4.0 / (1.0 - 4.0 * 32.0 / 256.0);
    automatic int sll_k1 = int'(4.0 * sll_hz * 0.001 * 2097152.0 / subc_slope);

    env.read_sample(n);
    truth = env.generator.truth(satellites[i], 0, n + 2000 + env.antenna_offset[0]);
    chips = real'(truth.chip) + truth.chip_fraction + offset_chips;
    whole = longint'($floor(chips));
    sec   = truth.secondary_index;
    if (whole < 0) begin
      whole += PRIMARY_LEN;
      sec = (sec + SECONDARY_LEN - 1) % SECONDARY_LEN;
    end else if (whole >= PRIMARY_LEN) begin
      whole -= PRIMARY_LEN;
      sec = (sec + 1) % SECONDARY_LEN;
    end
    env.start_channel(CHANNELS[i], 0, n + 2000, int'(whole), int'(longint'($floor(
                      (chips - $floor(chips)) * 4294967296.0))), sec,
                      int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)), sv.data_w, sv.data_p, sv.pilot_w,
                      sv.pilot_p, sv.secondary_w, sv.secondary_p, 32, 32, LOCK_COUNT);

    // Widen the DLL and close the SLL through a LOOP commit on the running channel
    env.write("CH_LOOP_CFG2", env.loop_word(2, 10.0, 10.0, dll_hz, 32), CHANNELS[i]);
    env.write("CH_LOOP_CFG3", sll_k1 << env.shift("CH_LOOP_CFG3_SLL_K1"), CHANNELS[i]);
    env.write("CMD_COMMIT", (CHANNELS[i] << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
              "CMD_COMMIT_OP")));
    env.wait_command_taken();
    $display("[%0d] channel %0d started %.2f chip off, DLL %.1f Hz, SLL %.1f Hz (sll_k1 %0d)", env.cycle,
             CHANNELS[i], offset_chips, dll_hz, sll_hz, sll_k1);
  endtask

  function automatic bit settled();
    foreach (CHANNELS[i]) begin
      if (steps[i] == 0 || !locked[i] || last_meas[i] < step_sample[i] + longint'(FINAL_MS) * SAMPLE_RATE_HZ / 1000) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial
    if (selected) begin
      automatic logic [31:0] value;
      automatic longint n;
      automatic int max_ms = 400;
      automatic int elapsed_ms = 0;
      automatic real dll_hz = 3.0;
      automatic real sll_hz = 25.0;
      automatic real side = 0.5;

      if ($value$plusargs("max_ms=%d", max_ms)) $display("top_side_peak: run at most %0d ms", max_ms);
      if ($value$plusargs("dll_hz=%f", dll_hz)) $display("top_side_peak: DLL %.1f Hz", dll_hz);
      if ($value$plusargs("sll_hz=%f", sll_hz)) $display("top_side_peak: SLL %.1f Hz", sll_hz);
      env.setup("top_side_peak", 2_000_000 + longint'(max_ms) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
      foreach (satellites[i]) begin
        satellites[i]  = env.add_satellite(45.0);
        last_record[i] = -1;
        last_meas[i]   = -1;
      end
      env.quiet = 1'b1;
      env.power_up();
      env.wait_codegen_ready(300_000);
      env.read("LOOP_APPLY_DELAY", value);
      env.apply_delay = int'(value[15:0]);
      env.setup_rings(4096);
      env.calibrate(0);

      // Start one channel on each side peak of the BOC(1,1) correlation
      if (env.random.range(0, 1) == 1) side = -side;
      start_off_peak(0, side, dll_hz, sll_hz);
      start_off_peak(1, -side, dll_hz, sll_hz);
      env.read_sample(n);
      env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 1000);

      // Track until both have stepped, locked and settled
      while (elapsed_ms < max_ms && !settled()) begin
        env.samples(SAMPLE_RATE_HZ / 1000);
        elapsed_ms++;
        scan();
        take_measurements();
        take_records();
        if (elapsed_ms % 10 == 0) begin
          foreach (CHANNELS[i]) begin
            $display(
                "[%0d] %0d ms: channel %0d state %0d subc_ofs %.3f chip, code %.3f chip from the generator, %0d steps",
                env.cycle, elapsed_ms, CHANNELS[i], last_state[i], real'(last_offset[i]) / 4294967296.0,
                env.truth_error(CHANNELS[i], satellites[i], last_record[i]), steps[i]);
          end
        end
      end

      foreach (CHANNELS[i]) begin
        env.check(steps[i] == 1 && locked[i] && meas_after_step[i] >= 20, $sformatf(
                  "channel %0d: %0d steps, locked %0d, %0d settled measurements within %0d ms",
                  CHANNELS[i],
                  steps[i],
                  locked[i],
                  meas_after_step[i],
                  elapsed_ms
                  ));
        env.check(final_code[i] < 0.1 && final_code[i] > -0.1, $sformatf(
                  "channel %0d code estimate %.4f chip from the generator %0d ms after its step",
                  CHANNELS[i],
                  final_code[i],
                  FINAL_MS
                  ));
        env.check(last_state[i] == TRACK_LOCKED, $sformatf("channel %0d ends in state %0d", CHANNELS[i], last_state[i]
                  ));
        $display("top_side_peak: channel %0d worst code error %.4f chip, subcarrier %.4f chip after settling",
                 CHANNELS[i], worst_code[i], worst_subcarrier[i]);
      end
      $display("top_side_peak: %0d ms simulated", elapsed_ms);
      env.finish();
    end
end
