// Two streaming channels steered by a host loop on their dump records

if (1) begin : top_stream_rates
  bit selected = kg_tb_test_pkg::picked("top_stream_rates");

  localparam int CHANNELS[2] = '{3, 11};
  localparam int RUN_MS = 14;
  localparam longint MS_SAMPLES = SAMPLE_RATE_HZ / 1000;
  localparam longint WINDOW = MS_SAMPLES - 64;
  localparam real LOOP_GAIN = 0.3;

  typedef enum {
    APPLY_AHEAD,
    APPLY_LATE,
    APPLY_FAR,
    APPLY_REPLACED
  } apply_case_e;

  int satellites[2];
  longint last_dump[2] = '{-1, -1};
  real last_prompt[2][2];
  bit have_prompt[2];
  real frequency_error[2];
  int programmed_rate[2];
  int dumps_checked[2];
  int measurements_checked;
  int taps_checked;
  int rate_writes;

  function automatic int index_of(int channel);
    foreach (CHANNELS[c]) if (CHANNELS[c] == channel) return c;
    return -1;
  endfunction

  // Dump record against the channel model, then the loop's frequency discriminator
  function automatic void take_dump(entry_t entry);
    dump_record_t record = dump_record_t'(entry);
    int c = index_of(int'(record.channel));
    kg_channel_model model;
    longint sample = longint'({record.sample_hi, record.sample_lo});
    longint predicted;
    kg_code_state_t last;
    real prompt_i;
    real prompt_q;
    bit ok;

    if (c < 0 || int'(record.gen) != env.expected_gen[CHANNELS[c]]) begin
      env.check(1'b0, $sformatf("dump record of channel %0d gen %0d", record.channel, record.gen));
      return;
    end
    model = env.models[CHANNELS[c]];
    if (last_dump[c] >= 0) predicted = model.next_dump(last_dump[c]);
    else if (model.start_known) predicted = model.next_dump(model.start_sample);
    else begin
      predicted = model.next_dump(env.start_low[CHANNELS[c]]);
      if (predicted != model.next_dump(env.start_high[CHANNELS[c]])) predicted = sample;
    end
    last = model.code_state(sample - 1);
    ok = sample == predicted && record.flags[FLAG_EPOCH] == (model.code_state(sample).chip == 0) &&
        int'(record.ms_idx) == last.ms && int'(record.sec_idx) == last.sec && int'(record.antenna) == 0;
    env.check(ok, $sformatf("channel %0d dump at %0d, expected %0d, ms %0d sec %0d (expected %0d %0d)", CHANNELS[c],
                            sample, predicted, record.ms_idx, record.sec_idx, last.ms, last.sec));

    // Taps of a few whole intervals
    if (last_dump[c] >= 0 && model.start_known && taps_checked < 4) begin
      longint taps[NUM_TAPS][2];
      if (env.expected_taps(CHANNELS[c], last_dump[c], sample - 1, taps)) begin
        ok = 1'b1;
        for (int k = 0; k < NUM_TAPS; k++) begin
          ok &= longint'(record.taps[k].i) == (taps[k][0] >>> record.tap_shift);
          ok &= longint'(record.taps[k].q) == (taps[k][1] >>> record.tap_shift);
        end
        env.check(ok, $sformatf("channel %0d taps of the dump at %0d", CHANNELS[c], sample));
        taps_checked++;
      end
    end
    last_dump[c] = sample;
    dumps_checked[c]++;

    // Cross and dot products of successive pilot prompts, which ignore a sign flip
    prompt_i = real'(record.taps[TAP_PILOT_P].i) * real'(1 << record.tap_shift);
    prompt_q = real'(record.taps[TAP_PILOT_P].q) * real'(1 << record.tap_shift);
    if (have_prompt[c]) begin
      real cross_product = last_prompt[c][0] * prompt_q - last_prompt[c][1] * prompt_i;
      real dot_product = last_prompt[c][0] * prompt_i + last_prompt[c][1] * prompt_q;
      if (dot_product != 0.0) frequency_error[c] = $atan(cross_product / dot_product) / (2.0 * 3.141592653589793 * 1.0e-3);
    end
    last_prompt[c][0] = prompt_i;
    last_prompt[c][1] = prompt_q;
    have_prompt[c] = 1'b1;
  endfunction

  function automatic void take_measurement(entry_t entry);
    meas_record_t record = meas_record_t'(entry);
    int c = index_of(int'(record.channel));
    kg_channel_model model;
    longint sample = longint'({record.sample_hi, record.sample_lo});
    longint carrier = longint'({record.carr_cycles, record.carr_phase});
    kg_code_state_t code;
    bit ok;

    if (c < 0 || int'(record.gen) != env.expected_gen[CHANNELS[c]]) begin
      env.check(1'b0, $sformatf("measurement of channel %0d gen %0d", record.channel, record.gen));
      return;
    end
    model = env.models[CHANNELS[c]];
    if (!model.start_known) begin
      ok = model.solve_start(sample, carrier);
      env.check(ok && model.start_sample >= env.start_low[CHANNELS[c]] &&
                    model.start_sample <= env.start_high[CHANNELS[c]], $sformatf(
                "channel %0d start sample %0d from the first measurement", CHANNELS[c], model.start_sample));
    end
    code = model.code_state(sample);
    ok = int'(record.chip_idx) == code.chip && record.code_frac == code.frac && int'(record.sec_idx) == code.sec &&
        carrier == model.carrier(sample) && record.carr_rate == model.carr_rate_at(sample) &&
        record.code_rate == model.code_rate_at(sample);
    env.check(ok, $sformatf(
              "channel %0d measurement at %0d: chip %0d frac %h carrier %h rates %0d %0d (expected %0d %h %h %0d %0d)",
              CHANNELS[c], sample, record.chip_idx, record.code_frac, carrier, record.carr_rate, record.code_rate,
              code.chip, code.frac, model.carrier(sample), model.carr_rate_at(sample), model.code_rate_at(sample)));
    measurements_checked++;
  endfunction

  task automatic drain();
    while (env.dump_entries.size() > 0) take_dump(env.dump_entries.pop_front().entry);
    while (env.meas_entries.size() > 0) take_measurement(env.meas_entries.pop_front().entry);
    while (env.track_entries.size() > 0) begin
      automatic track_record_t record = track_record_t'(env.track_entries.pop_front().entry);
      env.check(1'b0, $sformatf("tracking record of channel %0d at %0d", record.channel,
                                {record.sample_hi, record.sample_lo}));
    end
  endtask

  task automatic send_rates(int channel, longint apply, int carr_rate, int unsigned code_rate);
    env.write("CH_CARR_RATE", carr_rate, channel);
    env.write("CH_REF_CODE_FRAC", code_rate, channel);
    env.write("CH_MOVE_SAMPLE_LO", apply[31:0], channel);
    env.write("CH_MOVE_SAMPLE_HI", 32'(apply[47:32]), channel);
    env.write("CMD_COMMIT", (channel << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
              "CMD_COMMIT_OP")) | (1 << env.shift("CMD_COMMIT_RATES")));
    env.wait_command_taken();
  endtask

  // Loop step: rates from the discriminator, applied by the rule for the case
  task automatic write_rates(int c, apply_case_e apply_case);
    kg_channel_model model = env.models[CHANNELS[c]];
    chan_status_t status = '0;
    longint n;
    longint dump;
    longint base;
    longint written;
    longint expected;
    int carr_rate;
    int unsigned code_rate;
    real step_hz;

    // Write well inside an interval so that the next dump surely takes due rates
    env.read_sample(n);
    dump = model.next_dump(n);
    if (dump - n < 3000 || n - (dump - MS_SAMPLES) < 3000) begin
      env.samples(dump - n + 3000 - ((dump - n < 3000) ? 0 : MS_SAMPLES));
      env.read_sample(n);
      dump = model.next_dump(n);
    end
    base = dump + env.apply_delay;

    step_hz = LOOP_GAIN * frequency_error[c];
    if (step_hz > 20.0) step_hz = 20.0;
    if (step_hz < -20.0) step_hz = -20.0;
    carr_rate = programmed_rate[c] + int'(step_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ));
    code_rate = kg_channel_model::handoff_code_rate(carr_rate);

    case (apply_case)
      APPLY_AHEAD: written = base + 500;
      APPLY_LATE: written = base - 5000;
      APPLY_FAR: written = base + WINDOW + 700;
      default: written = base + 300;
    endcase
    if (apply_case == APPLY_REPLACED) begin
      send_rates(CHANNELS[c], base + WINDOW + 700, carr_rate + 5000, code_rate + 77);
    end
    send_rates(CHANNELS[c], written, carr_rate, code_rate);
    env.read_sample(n);
    env.check(n < dump - 500, $sformatf("channel %0d rates written by sample %0d, before the dump at %0d", CHANNELS[c],
                                        n, dump));
    expected = (apply_case == APPLY_LATE) ? base : written;
    model.add_update(expected, carr_rate, code_rate, 1'b1, status);
    programmed_rate[c] = carr_rate;
    rate_writes++;
    $display("[%0d] channel %0d %s: rate %0d written for sample %0d, next dump %0d, applies at %0d, step %.2f Hz",
             env.cycle, CHANNELS[c], apply_case.name(), carr_rate, written, dump, expected, step_hz);
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic kg_truth_t truth;
    automatic kg_b1c_satellite sv;
    automatic apply_case_e cases[4] = '{APPLY_AHEAD, APPLY_LATE, APPLY_FAR, APPLY_REPLACED};
    automatic int case_index[2] = '{0, 2};

    env.setup("top_stream_rates", 2_000_000 + longint'(RUN_MS + 4) * MS_SAMPLES * CYCLES_PER_SAMPLE);
    satellites[0] = env.add_satellite(45.0);
    satellites[1] = env.add_satellite(45.0);
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);

    // Start both channels in streaming mode with a frequency error for the loop to remove
    foreach (CHANNELS[c]) begin
      env.read_sample(n);
      sv = env.generator.satellites[satellites[c]];
      truth = env.generator.truth(satellites[c], 0, n + 2000 + env.antenna_offset[0]);
      programmed_rate[c] = int'((truth.doppler_hz + (c == 0 ? 15.0 : -12.0)) * 4294967296.0 / real'(SAMPLE_RATE_HZ));
      env.start_channel(CHANNELS[c], 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                        truth.secondary_index, programmed_rate[c], sv.data_w, sv.data_p, sv.pilot_w, sv.pilot_p,
                        sv.secondary_w, sv.secondary_p, 32, 32, 10, 16'hFFFF, 1'b1);
    end
    env.enable_measurements(n + 4000, MS_SAMPLES);

    // One loop step per channel every third millisecond, so a far apply is taken before the next write
    for (int ms = 1; ms <= RUN_MS; ms++) begin
      env.samples(MS_SAMPLES);
      drain();
      foreach (CHANNELS[c]) begin
        if (ms >= 2 && ms < RUN_MS - 1 && ms % 3 == c) begin
          write_rates(c, cases[case_index[c]]);
          case_index[c] = (case_index[c] + 1) % 4;
        end
      end
      foreach (CHANNELS[c]) begin
        truth = env.generator.truth(satellites[c], 0, last_dump[c] + env.antenna_offset[0]);
        $display("[%0d] %0d ms: channel %0d, %0d dumps, residual %.1f Hz measured, %.1f Hz true", env.cycle, ms,
                 CHANNELS[c], dumps_checked[c], frequency_error[c], truth.doppler_hz -
                 real'(env.models[CHANNELS[c]].carr_rate_at(last_dump[c])) * real'(SAMPLE_RATE_HZ) / 4294967296.0);
      end
      $display("[%0d] %0d ms: %0d measurements, %0d tap sets, %0d rate writes, %0d failed", env.cycle, ms,
               measurements_checked, taps_checked, rate_writes, env.failed);
    end
    env.samples(MS_SAMPLES);
    drain();
    env.check(dumps_checked[0] >= RUN_MS - 2 && dumps_checked[1] >= RUN_MS - 2 && measurements_checked >= RUN_MS,
              $sformatf("%0d and %0d dumps, %0d measurements checked", dumps_checked[0], dumps_checked[1],
                        measurements_checked));
    env.finish();
  end
end
