// Antenna move of a tracking channel

if (1) begin : top_move
  bit selected = kg_tb_test_pkg::picked("top_move");

  localparam int CHANNEL = 13;
  localparam int MOVE_MS = 4;
  localparam int RUN_MS = 8;
  localparam int MOVE_LEAD = 160;
  localparam int DUMP_GUARD = 50;

  // Commit a MOVE of the channel to the other antenna at a sample
  task automatic commit_move(longint move_sample);
    env.write("CH_MOVE_SAMPLE_LO", move_sample[31:0], CHANNEL);
    env.write("CH_MOVE_SAMPLE_HI", 32'(move_sample[47:32]), CHANNEL);
    env.write("CMD_COMMIT", (CHANNEL << env.shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("MOVE") << env.shift(
              "CMD_COMMIT_OP")));
  endtask

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic longint move_sample;
    automatic int satellite;
    automatic real error;

    env.setup("top_move", 2_000_000 + longint'(RUN_MS + 1) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
    satellite = env.add_satellite(45.0);
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    for (int a = 0; a < NUM_ANTENNAS; a++) env.calibrate(a);
    env.read_sample(n);
    env.start_on_satellite(CHANNEL, satellite, 0, n + 2000);
    env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 1000);

    // A one-antenna build refuses the move
    if (NUM_ANTENNAS < 2) begin
      for (int ms = 1; ms <= 2; ms++) begin
        env.samples(SAMPLE_RATE_HZ / 1000);
        env.drain(1'b1);
      end
      env.read_sample(n);
      commit_move(n + MOVE_LEAD);
      env.core_cycles(200);
      env.read("MGR_STATUS", value);
      env.check(value[15:0] == 1, $sformatf("move refused in a one-antenna build, MGR_STATUS %h", value));
      env.read("IRQ_STATUS", value);
      env.check(value[IRQ_CMD_ERROR], $sformatf("command error interrupt status, %h", value));
      env.samples(2 * SAMPLE_RATE_HZ / 1000);
      env.drain(1'b1);
      env.check(env.meas_count[CHANNEL] >= 2, $sformatf("%0d measurements still on antenna 0",
                                                        env.meas_count[CHANNEL]));
      env.finish();
    end

    // Track on antenna 0, then move in the middle of an interval
    for (int ms = 1; ms <= MOVE_MS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      env.drain(1'b1);
    end
    forever begin
      env.read_sample(n);
      move_sample = n + MOVE_LEAD;
      if (env.models[CHANNEL].next_dump(move_sample - DUMP_GUARD) > move_sample + DUMP_GUARD) break;
      env.samples(4 * DUMP_GUARD);
    end
    commit_move(move_sample);
    env.models[CHANNEL].move(move_sample, 1);
    env.wait_command_taken();
    $display("[%0d] channel %0d moved to antenna 1 at sample %0d, next dump %0d", env.cycle, CHANNEL, move_sample,
             env.models[CHANNEL].next_dump(move_sample));

    // Records and measurements go on from the same phase on antenna 1
    for (int ms = MOVE_MS + 1; ms <= RUN_MS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      env.drain(1'b1);
      $display("[%0d] %0d ms: %0d tracking and %0d measurement records checked, %0d failed", env.cycle, ms,
               env.track_checked, env.meas_checked, env.failed);
    end
    error = env.truth_error(CHANNEL, satellite, env.interval_start[CHANNEL]);
    env.check(error < 0.25 && error > -0.25, $sformatf("code %.4f chip from the truth on antenna 1", error));
    env.check(env.meas_count[CHANNEL] >= RUN_MS - 2 && env.track_count[CHANNEL] >= RUN_MS - 1, $sformatf(
              "%0d measurements and %0d records of the channel", env.meas_count[CHANNEL], env.track_count[CHANNEL]));
    env.read("MGR_STATUS", value);
    env.check(value[15:0] == 0, $sformatf("no refused command, MGR_STATUS %h", value));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    env.finish();
  end
end
