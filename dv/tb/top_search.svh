// Search, handoff and lock at the top level

if (1) begin : top_search_lock
  bit selected = kg_tb_test_pkg::picked("top_search_lock");

  localparam int CHANNEL = 0;
  localparam int TAG = 7;
  // Lock bound of a handed-off start in the loop engine's specification
  localparam int LOCK_BOUND_MS = 100;

  int target;
  longint locked_at = -1;
  bit start_checked;

  // Catch the first locked record before the model consumes it
  function automatic void scan();
    foreach (env.track_entries[i]) begin
      automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
      if (int'(record.channel) != CHANNEL || record.flags[FLAG_DISCARDED]) continue;
      if (record.track_state == TRACK_LOCKED && record.flags[FLAG_PLL_LOCK] && locked_at < 0) begin
        locked_at = longint'({record.sample_hi, record.sample_lo});
        $display("[%0d] channel %0d locked at sample %0d, C/N0 %.1f dB-Hz", env.cycle, CHANNEL, locked_at,
                 real'(record.cn0) / 256.0);
      end
    end
  endfunction

  // Code and Doppler of the start against the generator at the start sample
  function automatic void check_start();
    kg_channel_model model = env.models[CHANNEL];
    kg_code_state_t code = model.code_state(model.start_sample);
    kg_truth_t truth = truth_at(target, model.antenna, model.start_sample, 0.0);
    real model_chips = real'(code.chip) + real'(code.frac) / 4294967296.0;
    real true_chips = real'(truth.chip) + truth.chip_fraction;
    real code_error = circular_distance(model_chips, true_chips, real'(PRIMARY_LEN));
    real doppler = real'(model.carr_rate0) * real'(SAMPLE_RATE_HZ) / 4294967296.0;
    env.check(code_error <= 0.25 && code_error >= -0.25, $sformatf(
              "start at sample %0d: code %.4f chip from the truth", model.start_sample, code_error));
    env.check(doppler - truth.doppler_hz <= 62.5 && doppler - truth.doppler_hz >= -62.5, $sformatf(
              "start Doppler %.1f Hz, truth %.1f Hz", doppler, truth.doppler_hz));
    start_checked = 1'b1;
  endfunction

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic int block;
    automatic int elapsed_ms = 0;
    automatic int max_ms = 150;
    automatic search_job_t job;
    automatic search_event_t result;
    automatic search_event_t started;
    automatic kg_truth_t truth;
    automatic real true_q;
    automatic real true_bins;

    if ($value$plusargs("max_ms=%d", max_ms)) $display("top_search_lock: track at most %0d ms", max_ms);
    env.setup("top_search_lock", 8_000_000 + longint'(max_ms) * SAMPLE_RATE_HZ / 1000 * CYCLES_PER_SAMPLE);
    target = env.add_satellite(45.0);
    void'(env.add_satellite(45.0));
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    setup_handoff(1'b0, 10, 30 * 256, 1'b1);
    env.write("IRQ_ENABLE", (1 << IRQ_ACQ_DONE) | (1 << IRQ_MGR_EVENT));
    env.write("ACQ_CTRL", 1);

    // Let the capture bank fill one snapshot
    $display("[%0d] capturing %0d samples", env.cycle, SNAPSHOT_SAMPLES);
    $fflush();
    env.samples(SNAPSHOT_SAMPLES + 2000);

    // Push a narrow job around the truth
    job = job_for_satellite(target, TAG);
    job.handoff = 1'b1;
    job.auto_assign = 1'b1;
    job.t2 = 2 * 256;
    env.read_sample(n);
    truth = truth_at(target, 0, n, 0.0);
    job.centre_doppler = int'(truth.doppler_hz / 62.5) + env.random.range(-12, 12);
    centre_snapshot(target, 0, 30, block);
    job.first_block = block;
    job.last_block = block;
    push_job(job);

    // Result against the truth at its snapshot start
    next_event(result, 2_000_000);
    true_q = quarter_chips_at(target, 0, result.n0, real'(result.n0_frac) / 256.0);
    truth = truth_at(target, 0, result.n0, 0.5);
    true_bins = truth.doppler_hz / 62.5;
    env.check(result.valid && result.kind == EVENT_RESULT && result.tag == TAG && result.antenna == 0 &&
                  !result.reacq, $sformatf(
              "result event of job %0d: kind %0d tag %0d", TAG, result.kind, result.tag));
    env.check(result.pass == ratio_pass(result, job.t1, job.t2), "pass flag agrees with the reported powers");
    env.check(result.pass, "present satellite passes the ratio tests");
    env.check(result.n0_frac == 128, $sformatf("n0 fraction %0d of 256", result.n0_frac));
    env.check(circular_distance(real'(result.code_phase[0]), true_q, real'(QUARTER_CHIPS)) <= 1.0 &&
                  circular_distance(real'(result.code_phase[0]), true_q, real'(QUARTER_CHIPS)) >= -1.0, $sformatf(
              "peak code phase %0d quarter chips, truth %.2f", result.code_phase[0], true_q));
    env.check(real'(result.doppler[0]) - true_bins <= 1.0 && real'(result.doppler[0]) - true_bins >= -1.0, $sformatf(
              "peak Doppler %0d fine bins, truth %.2f", result.doppler[0], true_bins));
    env.read("IRQ_STATUS", value);
    env.check(value[IRQ_ACQ_DONE] && value[IRQ_MGR_EVENT] && env.irq, $sformatf(
              "search interrupts, status %h irq %0d", value, env.irq));
    env.write("IRQ_STATUS", value);

    // Handoff to the lowest free channel
    next_event(started, 200_000);
    env.check(started.kind == EVENT_STARTED && started.channel == CHANNEL && started.gen == 1, $sformatf(
              "STARTED event on channel %0d gen %0d", started.channel, started.gen));
    env.read_sample(n);
    model_handoff(CHANNEL, target, started.gen, result, n + 64);
    env.read("MGR_ACTIVE_LO", value);
    env.check(value == 32'(1 << CHANNEL), $sformatf("active channels %h", value));
    env.enable_measurements(n + 1000, SAMPLE_RATE_HZ / 1000);

    // Track until lock
    while (elapsed_ms < max_ms && locked_at < 0) begin
      env.samples(SAMPLE_RATE_HZ / 1000);
      elapsed_ms++;
      scan();
      env.drain(elapsed_ms < 4);
      if (!start_checked && env.models[CHANNEL].start_known) check_start();
      if (elapsed_ms % 10 == 0) begin
        automatic longint last = env.interval_start[CHANNEL];
        automatic chan_status_t status = env.models[CHANNEL].status_at(last + env.apply_delay);
        automatic kg_code_state_t code = env.models[CHANNEL].code_state(last);
        automatic kg_truth_t now = truth_at(target, 0, last, 0.0);
        automatic real code_error = circular_distance(real'(code.chip) + real'(code.frac) / 4294967296.0,
                                                      real'(now.chip) + now.chip_fraction, real'(PRIMARY_LEN));
        automatic real doppler_error = real'(env.models[CHANNEL].carr_rate_at(last)) * real'(SAMPLE_RATE_HZ) /
            4294967296.0 - now.doppler_hz;
        $display("[%0d] %0d ms tracked: state %0d, PLL %0d FLL %0d code %0d, C/N0 %.1f dB-Hz, code error %.3f chip, Doppler error %.1f Hz",
                 env.cycle, elapsed_ms, status.state, status.pll_lock, status.fll_lock, status.code_lock,
                 real'(status.cn0) / 256.0, code_error, doppler_error);

        // Flush the progress, which Verilator would hold until the end of the run
        $fflush();
      end
    end
    env.check(start_checked, "start sample known from the measurements");
    env.check(locked_at >= 0, $sformatf("channel %0d reached TRACK_LOCKED within %0d ms", CHANNEL, elapsed_ms));
    if (locked_at >= 0) begin
      automatic longint lock_samples = locked_at - env.models[CHANNEL].start_sample;
      $display("[%0d] channel %0d locked %.2f ms after its start", env.cycle, CHANNEL,
               real'(lock_samples) * 1000.0 / real'(SAMPLE_RATE_HZ));
      env.check(lock_samples * 1000 <= longint'(LOCK_BOUND_MS) * SAMPLE_RATE_HZ, $sformatf(
                "channel %0d locked %.2f ms after its start, bound %0d ms", CHANNEL,
                real'(lock_samples) * 1000.0 / real'(SAMPLE_RATE_HZ), LOCK_BOUND_MS));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      env.read("LANE_COUNTS", value, lane);
      env.check(value == 0, $sformatf("lane %0d late and stale counts %h", lane, value));
    end
    env.finish();
  end
end

if (1) begin : top_search_absent
  bit selected = kg_tb_test_pkg::picked("top_search_absent");

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic longint n;
    automatic int present;
    automatic int block;
    automatic search_job_t job;
    automatic search_event_t result;
    automatic search_event_t other;
    automatic bit taken;
    automatic real true_q;
    automatic kg_truth_t truth;

    env.setup("top_search_absent", 9_000_000);
    present = env.add_satellite(45.0);
    void'(env.add_satellite(45.0));
    env.quiet = 1'b1;
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.setup_rings(4096);
    env.calibrate(0);
    setup_handoff(1'b0);
    env.write("ACQ_CTRL", 1);
    env.samples(SNAPSHOT_SAMPLES + 2000);

    // Codes that no generated satellite uses
    job = job_for_satellite(present, 3);
    do begin
      taken = 1'b0;
      job.pilot_w = env.random.range(1, 5121);
      job.pilot_p = env.random.range(1, PRIMARY_N);
      foreach (env.generator.satellites[s]) begin
        if (env.generator.satellites[s].pilot_w == job.pilot_w) taken = 1'b1;
      end
    end while (taken);
    job.handoff = 1'b1;
    job.auto_assign = 1'b1;
    job.centre_doppler = env.random.range(-64, 64);
    job.first_block = env.random.range(0, SEARCH_BLOCKS - 1);
    job.last_block = job.first_block;
    push_job(job);

    // The absent code fails and starts nothing
    next_event(result, 2_000_000);
    env.check(result.kind == EVENT_RESULT && result.tag == 3 && !result.pass, $sformatf(
              "absent code: kind %0d tag %0d pass %0d", result.kind, result.tag, result.pass));
    env.check(!ratio_pass(result, job.t1, job.t2), $sformatf(
              "peak %0d over noise mean %0d and runner-up %0d is below the thresholds", result.power[0],
              result.noise_mean, result.power[1]));
    env.samples(4000);
    env.read("MGR_EVENTS", value);
    env.check(!value[env.shift("MGR_EVENTS_VALID")], $sformatf("no event after the failed result, %h", value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(value == 0, $sformatf("no channel active, %h", value));
    env.read("ACQ_JOBS_DONE", value);
    env.check(value == 1, $sformatf("jobs done %0d", value));

    // A present code on the same frozen snapshot passes, and without handoff starts nothing
    job = job_for_satellite(present, 4);
    job.new_snapshot = 1'b0;
    true_q = quarter_chips_at(present, 0, result.n0, real'(result.n0_frac) / 256.0);
    truth = truth_at(present, 0, result.n0, 0.5);
    block = int'($floor(true_q + 0.5)) % QUARTER_CHIPS / NUM_HYPOTHESES;
    job.first_block = block;
    job.last_block = block;
    job.centre_doppler = int'(truth.doppler_hz / 62.5);
    push_job(job);
    next_event(other, 2_000_000);
    env.check(other.pass == ratio_pass(other, job.t1, job.t2), "pass flag agrees with the reported powers");
    env.check(real'(other.doppler[0]) - truth.doppler_hz / 62.5 <= 1.0 && real'(other.doppler[0]) - truth.doppler_hz /
                  62.5 >= -1.0, $sformatf("peak Doppler %0d fine bins, truth %.2f", other.doppler[0],
                                          truth.doppler_hz / 62.5));
    env.check(other.kind == EVENT_RESULT && other.tag == 4 && other.pass && other.n0 == result.n0, $sformatf(
              "present code on the frozen snapshot: tag %0d pass %0d n0 %0d", other.tag, other.pass, other.n0));
    env.check(circular_distance(real'(other.code_phase[0]), true_q, real'(QUARTER_CHIPS)) <= 1.0 &&
                  circular_distance(real'(other.code_phase[0]), true_q, real'(QUARTER_CHIPS)) >= -1.0, $sformatf(
              "peak code phase %0d quarter chips, truth %.2f", other.code_phase[0], true_q));
    env.samples(4000);
    env.read("MGR_EVENTS", value);
    env.check(!value[env.shift("MGR_EVENTS_VALID")], $sformatf("no event after a result without handoff, %h", value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(value == 0, $sformatf("still no channel active, %h", value));
    env.finish();
  end
end
