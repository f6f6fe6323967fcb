// Every channel for 30 ms with half the write beats stalled

if (1) begin : top_sustained
  bit selected = kg_tb_test_pkg::picked("top_sustained");

  localparam int RUN_MS = 30;
  localparam int SATELLITES = 8;

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic longint run_start;
    automatic int satellites[SATELLITES];

    env.setup("top_sustained", 64'd20_000_000);
    foreach (satellites[s]) satellites[s] = env.add_satellite(real'(env.random.range(40, 50)));
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    if (NUM_ANTENNAS > 1) env.calibrate(1);

    // Half the W beats stalled, random AW stalls and late responses
    env.u_memory.w_ready_probability  = 0.5;
    env.u_memory.aw_ready_probability = 0.7;
    env.u_memory.response_delay_max   = 24;

    env.read_sample(n);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      env.start_on_satellite(c, satellites[c%SATELLITES], (c / SATELLITES) % NUM_ANTENNAS, n + 2000 + 40 * c);
    end
    env.read_sample(n);
    env.enable_measurements(n + 100, SAMPLE_RATE_HZ / 10000);
    run_start = env.cycle;

    for (int ms = 1; ms <= RUN_MS; ms++) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      env.drain(1'b0);
      $display("[%0d] %0d ms: %0d tracking and %0d measurement records checked, %0d failed", env.cycle, ms,
               env.track_checked, env.meas_checked, env.failed);
    end
    $display("[%0d] %0d cycles for %0d ms of %0d channels", env.cycle, env.cycle - run_start, RUN_MS, NUM_CHANNELS);

    // Nothing dropped, late or lost
    env.read_sample(n);
    env.core_cycles(4000);
    env.drain(1'b0);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      automatic longint pending = env.models[c].next_dump(env.interval_start[c]);
      env.check(env.track_count[c] > 0 && pending > n - 2 * env.apply_delay, $sformatf(
                "channel %0d gave %0d tracking records, next dump at %0d, now %0d", c, env.track_count[c], pending, n));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      env.read("RING_STATUS", value, ring);
      env.check(value == 0, $sformatf("ring %0d status %h under backpressure", ring, value));
    end
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      env.read("FE_OVERFLOW", value, antenna);
      env.check(value == 0, $sformatf("antenna %0d overflow count %0d", antenna, value));
    end
    env.read("LOOP_LATENCY", value);
    env.check(value <= 384, $sformatf("worst loop latency %0d cycles", value));
    env.read("MEAS_MISSED", value);
    env.check(value == 0, $sformatf("missed epochs %0d", value));
    env.finish();
  end
end
