// Software loop on streamed dumps at the top level

if (1) begin : top_stream
  bit selected = kg_tb_test_pkg::picked("top_stream");

  localparam int CHANNEL = 11;
  localparam int RUN_MS = 10;
  localparam int RATE_EVERY_MS = 2;
  localparam int TAP_CHECKS = 3;

  int satellite;
  longint last_dump = -1;
  int dumps_checked;
  int taps_checked;
  int measurements_checked;
  int rate_writes;

  // One dump record against the channel model, taps for the first few
  function automatic void check_dump(entry_t entry);
    dump_record_t record = dump_record_t'(entry);
    kg_channel_model model = env.models[CHANNEL];
    longint sample = longint'({record.sample_hi, record.sample_lo});
    longint predicted;
    kg_code_state_t last;
    bit ok;

    if (int'(record.channel) != CHANNEL || int'(record.gen) != env.expected_gen[CHANNEL]) begin
      env.check(1'b0, $sformatf("dump record of channel %0d gen %0d", record.channel, record.gen));
      return;
    end
    if (last_dump >= 0) begin
      predicted = model.next_dump(last_dump);
    end else if (model.start_known) begin
      predicted = model.next_dump(model.start_sample);
    end else begin
      predicted = model.next_dump(env.start_low[CHANNEL]);
      if (predicted != model.next_dump(env.start_high[CHANNEL])) predicted = sample;
    end
    last = model.code_state(sample - 1);
    ok = sample == predicted && record.flags[FLAG_EPOCH] == (model.code_state(sample).chip == 0) &&
        int'(record.ms_idx) == last.ms && int'(record.sec_idx) == last.sec &&
        record.sec_chip == model.secondary_chips[last.sec] && int'(record.antenna) == model.antenna;
    env.check(ok, $sformatf(
              "dump at %0d (expected %0d) epoch %0d ms %0d sec %0d chip %0d (expected %0d %0d %0d)", sample, predicted,
              record.flags[FLAG_EPOCH], record.ms_idx, record.sec_idx, record.sec_chip, last.ms, last.sec,
              model.secondary_chips[last.sec]));
    dumps_checked++;

    // Taps of a whole interval, narrowed by the record's shift
    if (last_dump >= 0 && model.start_known && taps_checked < TAP_CHECKS) begin
      longint taps[NUM_TAPS][2];
      if (env.expected_taps(CHANNEL, last_dump, sample - 1, taps)) begin
        ok = 1'b1;
        for (int k = 0; k < DUMP_RECORD_TAPS; k++) begin
          longint expected_i = (k < NUM_TAPS) ? taps[k][0] >>> record.tap_shift : 0;
          longint expected_q = (k < NUM_TAPS) ? taps[k][1] >>> record.tap_shift : 0;
          if (longint'(record.taps[k].i) != expected_i || longint'(record.taps[k].q) != expected_q) begin
            ok = 1'b0;
            $display("  tap %0d: %0d %0d, expected %0d %0d (shift %0d)", k, record.taps[k].i, record.taps[k].q,
                     expected_i, expected_q, record.tap_shift);
          end
        end
        env.check(ok, $sformatf("taps of the dump at %0d, shift %0d", sample, record.tap_shift));
        taps_checked++;
      end
    end
    last_dump = sample;
  endfunction

  // Measurement phase against the sum of the programmed rates
  function automatic void check_measurement(entry_t entry);
    meas_record_t record = meas_record_t'(entry);
    kg_channel_model model = env.models[CHANNEL];
    longint sample = longint'({record.sample_hi, record.sample_lo});
    longint carrier = longint'({record.carr_cycles, record.carr_phase});
    kg_code_state_t code;
    bit ok;

    if (int'(record.channel) != CHANNEL || int'(record.gen) != env.expected_gen[CHANNEL]) begin
      env.check(1'b0, $sformatf("measurement of channel %0d gen %0d", record.channel, record.gen));
      return;
    end
    if (!model.start_known) begin
      ok = model.solve_start(sample, carrier);
      env.check(ok && model.start_sample >= env.start_low[CHANNEL] && model.start_sample <= env.start_high[CHANNEL],
                $sformatf("start sample %0d from the first measurement", model.start_sample));
    end
    code = model.code_state(sample);
    ok = int'(record.chip_idx) == code.chip && record.code_frac == code.frac && int'(record.ms_idx) == code.ms &&
        int'(record.sec_idx) == code.sec && carrier == model.carrier(sample) &&
        record.carr_rate == model.carr_rate_at(sample) && record.code_rate == model.code_rate_at(sample) &&
        int'(record.antenna) == model.antenna;
    env.check(ok, $sformatf(
              "measurement at %0d: chip %0d frac %h sec %0d carrier %h rates %0d %0d (expected %0d %h %0d %h %0d %0d)",
              sample, record.chip_idx, record.code_frac, record.sec_idx, carrier, record.carr_rate, record.code_rate,
              code.chip, code.frac, code.sec, model.carrier(sample), model.carr_rate_at(sample),
              model.code_rate_at(sample)));
    measurements_checked++;
  endfunction

  // Host loop step: rates from the truth with a dither, due at the dump after the write lands
  task automatic write_rates();
    longint n;
    longint apply;
    longint due_dump;
    kg_truth_t truth;
    int carr_rate;
    int unsigned code_rate;
    chan_status_t status = '0;
    env.read_sample(n);

    // Aim past that dump's own apply sample, so the rates apply exactly at the written sample. The dump before
    // it is a whole millisecond earlier, too early for the rates to be due there.
    due_dump = env.models[CHANNEL].next_dump(n + 100);
    apply = due_dump + env.apply_delay + 500;
    truth = truth_at(satellite, 0, apply, 0.0);
    carr_rate = int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)) + env.random.range(-2000, 2000);
    code_rate = kg_channel_model::handoff_code_rate(carr_rate) + env.random.range(-40, 40);
    env.write("CH_CARR_RATE", carr_rate, CHANNEL);
    env.write("CH_REF_CODE_FRAC", code_rate, CHANNEL);
    env.write("CH_MOVE_SAMPLE_LO", apply[31:0], CHANNEL);
    env.write("CH_MOVE_SAMPLE_HI", 32'(apply[47:32]), CHANNEL);
    env.write("CMD_COMMIT", (CHANNEL << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("LOOP") << env.shift(
              "CMD_COMMIT_OP")) | (1 << env.shift("CMD_COMMIT_RATES")));
    env.wait_command_taken();
    env.models[CHANNEL].add_update(apply, carr_rate, code_rate, 1'b1, status);
    rate_writes++;
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic kg_truth_t truth;
    automatic kg_b1c_satellite sv;

    env.setup("top_stream", 2_000_000 + longint'(RUN_MS + 2) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
    satellite = env.add_satellite(45.0);
    sv = env.generator.satellites[satellite];
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);

    // Start in streaming mode; the C/N0 floor keeps it on 1 ms dumps
    env.read_sample(n);
    truth = env.generator.truth(satellite, 0, n + 2000 + env.antenna_offset[0]);
    env.start_channel(CHANNEL, 0, n + 2000, truth.chip, int'(longint'($floor(truth.chip_fraction * 4294967296.0))),
                      truth.secondary_index, int'(truth.doppler_hz * 4294967296.0 / real'(SAMPLE_RATE_HZ)),
                      sv.data_w, sv.data_p, sv.pilot_w, sv.pilot_p, sv.secondary_w, sv.secondary_p, 32, 32, 10,
                      16'hFFFF, 1'b1);
    env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 1000);

    for (int ms = 1; ms <= RUN_MS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      while (env.dump_entries.size() > 0) begin
        check_dump(env.dump_entries[0].entry);
        void'(env.dump_entries.pop_front());
      end
      while (env.meas_entries.size() > 0) begin
        check_measurement(env.meas_entries[0].entry);
        void'(env.meas_entries.pop_front());
      end
      while (env.track_entries.size() > 0) begin
        automatic track_record_t record = track_record_t'(env.track_entries[0].entry);
        void'(env.track_entries.pop_front());
        env.check(1'b0, $sformatf("tracking record of channel %0d at %0d for a streaming channel", record.channel,
                                  {record.sample_hi, record.sample_lo}));
      end
      if (ms % RATE_EVERY_MS == 0 && ms < RUN_MS) write_rates();
      $display("[%0d] %0d ms: %0d dumps, %0d with taps, %0d measurements, %0d rate writes, %0d failed", env.cycle, ms,
               dumps_checked, taps_checked, measurements_checked, rate_writes, env.failed);
    end
    env.check(dumps_checked >= RUN_MS - 3 && measurements_checked >= RUN_MS - 5 && taps_checked == TAP_CHECKS,
              $sformatf("%0d dumps, %0d measurements and %0d tap sets checked", dumps_checked, measurements_checked,
                        taps_checked));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    env.finish();
  end
end
