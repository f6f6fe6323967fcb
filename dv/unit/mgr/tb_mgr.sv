// Channel manager testbench

module tb_mgr;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_tb_test_pkg::*;
  import tb_mgr_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;
  longint cycle_count = 0;
  string name;

  kg_slot_if slot ();
  kg_stream_if #(.T(host_cmd_t)) host_cmds ();
  kg_stream_if #(.T(acq_job_t)) host_jobs ();
  kg_update_if #(.T(lane_cmd_t)) lane_cmd ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_stream_if #(.T(loss_event_t)) loss_events ();
  kg_stream_if #(.T(acq_job_t)) acq_jobs ();
  kg_stream_if #(.T(acq_result_t)) acq_results ();
  kg_notch_if notch ();
  acq_hint_t acq_hint;
  acq_banks_t acq_banks;
  handoff_cfg_t handoff_cfg;
  reacq_cfg_t reacq_cfg;
  logic event_pop = 1'b0;
  mgr_status_t status;
  logic cmd_error_event;
  logic job_refused_event;
  logic mgr_event;
  logic notch_event;

  kg_chan_mgr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot             (slot),
      .host_cmds        (host_cmds),
      .host_jobs        (host_jobs),
      .lane_cmd         (lane_cmd),
      .loop_cmds        (loop_cmds),
      .loss_events      (loss_events),
      .acq_jobs         (acq_jobs),
      .acq_hint         (acq_hint),
      .acq_banks        (acq_banks),
      .acq_results      (acq_results),
      .notch            (notch),
      .handoff_cfg      (handoff_cfg),
      .reacq_cfg        (reacq_cfg),
      .event_pop        (event_pop),
      .status           (status),
      .cmd_error_event  (cmd_error_event),
      .job_refused_event(job_refused_event),
      .mgr_event        (mgr_event),
      .notch_event      (notch_event)
  );

  always #5 clk = ~clk;

  // Watchdog, longer for the tests that wait for captures of 10 ms snapshots
  initial begin
    repeat (3_000_000) @(posedge clk);
    if (test_name() inside {"mgr_reacq_all", "mgr_reacq_capture", "mgr_reacq_share", "mgr_reacq_retry",
                            "mgr_wrap_reacq"})
      repeat (40_000_000) @(posedge clk);
    $fatal(1, "tb_mgr: watchdog expired at cycle %0d", cycle_count);
  end

  // Slot bus
  sample_n_t start_n = 48'h0000_1234_5000;
  sample_n_t sample_now = 48'h0000_1234_5000;
  int slot_cycle = 0;

  assign slot.sample_n = sample_now;
  assign slot.cycle = CYCLE_IN_SLOT_W'(slot_cycle);
  assign slot.slot_start = (slot_cycle == 0);
  assign slot.sample = '0;
  assign slot.notch_flag = '0;

  // Clear n with the core reset, as the front end does, in the tests that set this
  bit slot_clear_in_reset = 1'b0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (slot_clear_in_reset && !rst_n) begin
      slot_cycle <= 0;
      sample_now <= '0;
    end else if (slot_cycle == CYCLES_PER_SAMPLE - 1) begin
      slot_cycle <= 0;
      sample_now <= sample_now + 1'b1;
    end else begin
      slot_cycle <= slot_cycle + 1;
    end
  end

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%s: error: %s", name, what);
    end
  endtask

  // Lane model: one command register per channel, freed after its apply sample, and one code-fetch
  // load per lane every 384 cycles
  int lane_ready_pct = 100;
  bit lane_reg_busy[NUM_CHANNELS];
  sample_n_t lane_reg_apply[NUM_CHANNELS];
  longint lane_last_load[NUM_LANES];
  bit lane_allow;
  int late_starts = 0;

  typedef struct {
    int channel;
    gen_t gen;
    sample_n_t apply;
    sample_n_t taken;
    lane_cmd_t payload;
  } lane_seen_t;

  lane_seen_t lane_seen[$];
  loop_cmd_t loop_seen[$];
  acq_job_t jobs_seen[$];
  sample_n_t jobs_taken[$];
  int error_events = 0;
  int refused_events = 0;
  int event_pushes = 0;
  int notch_pushes = 0;
  int notch_alone = 0;

  always @(negedge clk) begin
    int ch;
    bit fetch_free;
    ch = int'(lane_cmd.lane) * CHANNELS_PER_LANE + int'(lane_cmd.slot);
    lane_allow = ($urandom_range(99) < lane_ready_pct);
    fetch_free = 1'b1;
    if (int'(lane_cmd.lane) < NUM_LANES && lane_cmd.payload.op == CMD_START) begin
      fetch_free = (cycle_count - lane_last_load[lane_cmd.lane] >= FETCH_LOAD_CYCLES);
    end
    lane_cmd.ready = rst_n && lane_allow && fetch_free && !(ch < NUM_CHANNELS && lane_reg_busy[ch]);
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (lane_reg_busy[c] && sample_after(sample_now, lane_reg_apply[c])) lane_reg_busy[c] <= 1'b0;
    end
    if (rst_n && lane_cmd.valid && lane_cmd.ready) begin
      int ch;
      longint lead;
      ch = int'(lane_cmd.lane) * CHANNELS_PER_LANE + int'(lane_cmd.slot);
      lane_seen.push_back('{ch, lane_cmd.gen, lane_cmd.apply_sample, sample_now, lane_cmd.payload});
      if (ch < NUM_CHANNELS) begin
        lane_reg_busy[ch]  <= 1'b1;
        lane_reg_apply[ch] <= lane_cmd.apply_sample;
      end
      lead = sample_diff(lane_cmd.apply_sample, sample_now) * CYCLES_PER_SAMPLE - slot_cycle;
      if (lane_cmd.payload.op == CMD_START) begin
        lane_last_load[lane_cmd.lane] <= cycle_count;
        if (lead < START_LOAD_CYCLES) late_starts++;
      end else if (lead <= 0) begin
        late_starts++;
      end
    end
    if (rst_n && loop_cmds.valid && loop_cmds.ready) loop_seen.push_back(loop_cmds.data);
    if (rst_n && acq_jobs.valid && acq_jobs.ready) begin
      jobs_seen.push_back(acq_jobs.data);
      jobs_taken.push_back(sample_now);
    end
    if (rst_n && cmd_error_event) error_events++;
    if (rst_n && job_refused_event) refused_events++;
    if (rst_n && mgr_event) event_pushes++;
    if (rst_n && notch_event) notch_pushes++;
    if (rst_n && notch_event && !mgr_event) notch_alone++;
  end

  int loop_ready_pct = 100;

  always @(posedge clk) loop_cmds.ready <= ($urandom_range(99) < loop_ready_pct);

  // Engine readiness is set by each test
  logic engine_ready = 1'b0;

  // Engine bank model. A job that cannot reuse the frozen window freezes the capture at its take,
  // or waits until the capture holds its snapshots, and the newest snapshot of a frozen window ends
  // at its freeze. The capture follows the hint while no job waits.
  localparam longint SPAN = longint'(ACQ_SNAPSHOT_SAMPLES) * DECIMATION;
  sample_n_t cap_start = 48'h0000_1234_5000 - SAMPLE_N_W'(4 * SPAN);
  int cap_antenna = 0;
  bit frozen_valid = 1'b0;
  int frozen_antenna = 0;
  int frozen_snapshots = 0;
  sample_n_t frozen_last_n0 = '0;
  bit model_waiting = 1'b0;
  // Tests that do not concern the banks let a job freeze a short capture at once
  bit model_waits = 1'b0;
  int model_need = 1;
  int model_hold = 0;
  sample_n_t job_window[$];
  bit job_reused[$];
  bit job_waited[$];
  sample_n_t freeze_samples[$];
  int reuse_misses = 0;

  function automatic int limit_snapshots(logic [2:0] count);
    if (count == 0) return 1;
    if (count > ACQ_SNAPSHOTS_PER_BANK) return ACQ_SNAPSHOTS_PER_BANK;
    return int'(count);
  endfunction

  function automatic int captured();
    longint held;
    held = sample_diff(sample_now, cap_start) / SPAN;
    return (held > ACQ_SNAPSHOTS_PER_BANK) ? ACQ_SNAPSHOTS_PER_BANK : int'(held);
  endfunction

  function automatic void model_freeze(int need);
    frozen_valid = 1'b1;
    frozen_antenna = cap_antenna;
    frozen_snapshots = captured();
    frozen_last_n0 = sample_now - SAMPLE_N_W'(SPAN);
    cap_start = sample_now;
    freeze_samples.push_back(sample_now);
    job_window.push_back(frozen_last_n0 - SAMPLE_N_W'((need - 1) * SPAN));
  endfunction

  // Move the frozen window as a freeze would, for the test of a window replaced before a take
  function automatic void model_move_window();
    frozen_last_n0 = sample_now - SAMPLE_N_W'(SPAN);
    cap_start = sample_now;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_waiting = 1'b0;
      model_hold = 0;
    end else begin
      if (model_hold > 0) model_hold--;
      if (model_waiting) begin
        if (captured() >= model_need) begin
          model_freeze(model_need);
          model_waiting = 1'b0;
        end
      end else if (acq_hint.valid && int'(acq_hint.antenna) != cap_antenna) begin
        cap_antenna = int'(acq_hint.antenna);
        cap_start   = sample_now;
      end
      if (acq_jobs.valid && acq_jobs.ready) begin
        int need;
        need = limit_snapshots(acq_jobs.data.noncoh_count);
        if (!acq_jobs.data.new_snapshot && frozen_valid && frozen_antenna == int'(acq_jobs.data.antenna) &&
            frozen_snapshots >= need) begin
          job_window.push_back(frozen_last_n0 - SAMPLE_N_W'((need - 1) * SPAN));
          job_reused.push_back(1'b1);
          job_waited.push_back(1'b0);
        end else begin
          if (acq_jobs.data.reacq && !acq_jobs.data.new_snapshot) reuse_misses++;
          job_reused.push_back(1'b0);
          if (cap_antenna != int'(acq_jobs.data.antenna)) begin
            cap_antenna = int'(acq_jobs.data.antenna);
            cap_start   = sample_now;
          end
          if (captured() >= need || !model_waits) begin
            model_freeze(need);
            job_waited.push_back(1'b0);
          end else begin
            model_waiting = 1'b1;
            model_need = need;
            job_waited.push_back(1'b1);
          end
        end
        model_hold = 8;
      end
    end
    acq_banks <= '{
        frozen_valid: frozen_valid,
        frozen_antenna: ANTENNA_W'(frozen_antenna),
        frozen_snapshots: 3'(frozen_snapshots),
        frozen_last_n0: frozen_last_n0,
        capture_antenna: ANTENNA_W'(cap_antenna),
        capture_snapshots: 3'(captured())
    };
  end

  // Drive readiness between clock edges, so that the model's own updates never race the manager
  always @(negedge clk) acq_jobs.ready = engine_ready && !model_waiting && (model_hold == 0);

  // Drivers
  task automatic send_cmd(host_cmd_t cmd);
    @(negedge clk);
    host_cmds.valid = 1'b1;
    host_cmds.data  = cmd;
    while (!host_cmds.ready) @(negedge clk);
    @(posedge clk);
    host_cmds.valid <= 1'b0;
  endtask

  task automatic push_job(acq_job_t job);
    @(negedge clk);
    host_jobs.valid = 1'b1;
    host_jobs.data  = job;
    @(posedge clk);
    host_jobs.valid <= 1'b0;
  endtask

  task automatic send_loss(int channel, gen_t generation, sample_n_t epoch, logic signed [31:0] carr_rate);
    @(negedge clk);
    loss_events.valid = 1'b1;
    loss_events.data = '0;
    loss_events.data.channel = channel_t'(channel);
    loss_events.data.gen = generation;
    loss_events.data.epoch_sample = epoch;
    loss_events.data.carr_rate = carr_rate;
    loss_events.data.code_rate = CODE_RATE_NOMINAL + 32'(floor_div(longint'(carr_rate), 1540));
    while (!loss_events.ready) @(negedge clk);
    @(posedge clk);
    loss_events.valid <= 1'b0;
  endtask

  task automatic send_result(acq_result_t result);
    @(negedge clk);
    acq_results.valid = 1'b1;
    acq_results.data  = result;
    while (!acq_results.ready) @(negedge clk);
    @(posedge clk);
    acq_results.valid <= 1'b0;
  endtask

  task automatic send_notch(notch_event_t notch_data);
    @(negedge clk);
    notch.valid = 1'b1;
    notch.event_data = notch_data;
    while (!notch.ready) @(negedge clk);
    @(posedge clk);
    notch.valid <= 1'b0;
  endtask

  task automatic pulse_notch_drop();
    @(negedge clk);
    notch.drop = 1'b1;
    @(negedge clk);
    notch.drop = 1'b0;
  endtask

  task automatic pop_event(output mgr_event_t head, output bit valid);
    @(negedge clk);
    valid = status.event_valid;
    head  = status.event_head;
    if (valid) begin
      event_pop = 1'b1;
      @(negedge clk);
      event_pop = 1'b0;
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until nothing is in flight
  task automatic wait_idle(int limit = 200_000);
    int waited;
    waited = 0;
    repeat (8) @(posedge clk);
    while ((status.cmd_busy || dut.u_cmd.s0_valid || dut.u_cmd.s1_valid || dut.u_cmd.s2_valid || dut.predict_busy ||
            (status.reacq_pending != '0 && engine_ready)) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    host_cmds.valid <= 1'b0;
    host_jobs.valid <= 1'b0;
    loss_events.valid <= 1'b0;
    acq_results.valid <= 1'b0;
    notch.valid <= 1'b0;
    notch.drop <= 1'b0;
    engine_ready <= 1'b0;
    foreach (lane_reg_busy[c]) lane_reg_busy[c] = 1'b0;
    foreach (lane_last_load[l]) lane_last_load[l] = -1000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_seen();
    lane_seen.delete();
    loop_seen.delete();
    jobs_seen.delete();
    jobs_taken.delete();
    job_window.delete();
    job_reused.delete();
    job_waited.delete();
    freeze_samples.delete();
    reuse_misses   = 0;
    error_events   = 0;
    refused_events = 0;
    event_pushes   = 0;
    notch_pushes   = 0;
    notch_alone    = 0;
  endtask

  // Random settings
  function automatic host_cmd_t blank_cmd(host_cmd_e op, int channel);
    host_cmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.channel = channel_t'(channel);
    return cmd;
  endfunction

  function automatic host_cmd_t random_start(int channel);
    host_cmd_t cmd;
    cmd = blank_cmd(HOST_CMD_START, channel);
    cmd.antenna = ANTENNA_W'($urandom_range(NUM_ANTENNAS - 1));
    cmd.carr_rate = $signed(32'($urandom_range(400_000))) - 32'sd200_000;
    cmd.ref_sample = sample_now;
    cmd.ref_chip = CHIP_IDX_W'($urandom_range(PRIMARY_LEN - 1));
    cmd.ref_code_frac = $urandom();
    cmd.ref_sec_idx = SEC_IDX_W'($urandom_range(SECONDARY_LEN - 1));
    cmd.data_code = primary_code_t'($urandom());
    cmd.pilot_code = primary_code_t'($urandom());
    cmd.sec_code = secondary_code_t'($urandom());
    cmd.code_spacing = SPACING_W'($urandom());
    cmd.subc_spacing = SPACING_W'($urandom());
    cmd.loop_cfg = loop_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    return cmd;
  endfunction

  function automatic acq_job_t random_job();
    acq_job_t job;
    job = acq_job_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    job.reacq = 1'b0;
    job.gen = '0;
    return job;
  endfunction

  // Search result for a job, with a peak at q and Doppler d
  function automatic acq_result_t make_result(acq_job_t job, bit pass, int q, int d, sample_n_t n0, int frac);
    acq_result_t result;
    result = '0;
    result.job = job;
    result.pass = pass;
    result.n0 = n0;
    result.n0_frac = N0_FRAC_W'(frac);
    result.antenna = job.antenna;
    result.peaks[0].power = 32'd90000;
    result.peaks[0].code_phase = CODE_PHASE_W'(q);
    result.peaks[0].doppler = doppler_t'(d);
    result.noise_mean = 32'd1000;
    return result;
  endfunction

  // Check one started channel against the independent handoff model
  task automatic check_start(lane_seen_t seen, acq_result_t result, string what);
    real rate_expect;
    real phase_expect;
    real phase_got;
    real error_chips;
    longint rate_got;
    rate_got = longint'(seen.payload.nco.carr_rate);
    rate_expect = bin_rate_real(longint'(result.peaks[0].doppler));
    check(seen.payload.op == CMD_START, $sformatf("%s: lane command %s", what, seen.payload.op.name()));
    check(real'(rate_got) - rate_expect < 1.0 && rate_expect - real'(rate_got) < 1.0, $sformatf(
          "%s: carrier rate %0d, expected %f", what, rate_got, rate_expect));
    phase_expect = result_phase_real(
        longint'(result.peaks[0].code_phase),
        longint'(result.n0),
        longint'(result.n0_frac),
        longint'(seen.apply),
        rate_got
    );
    phase_got = real'(seen.payload.nco.chip_idx) + real'(seen.payload.nco.code_frac) / TWO_32;
    error_chips = chip_distance(phase_got, phase_expect);
    check(error_chips < 0.01 && error_chips > -0.01, $sformatf(
          "%s: code phase %f, expected %f (%f chips)", what, phase_got, phase_expect, error_chips));
    check(int'(seen.payload.nco.ms_idx) == int'(seen.payload.nco.chip_idx) / CHIPS_PER_MS, $sformatf(
          "%s: millisecond index %0d at chip %0d", what, seen.payload.nco.ms_idx, seen.payload.nco.chip_idx));
    check(seen.payload.antenna == result.antenna, $sformatf("%s: antenna", what));
    check(
        seen.payload.pilot_code == result.job.pilot_code && seen.payload.data_code == result.job.data_code &&
          seen.payload.sec_code == result.job.sec_code,
        $sformatf("%s: codes", what));
    check(
        seen.payload.code_spacing == handoff_cfg.code_spacing && seen.payload.subc_spacing == handoff_cfg.subc_spacing,
        $sformatf("%s: spacings", what));
  endtask

  // Test: a full queue refuses a push, and the queue keeps order
  task automatic test_job_refuse();
    acq_job_t pushed[$];
    acq_job_t job;
    $display("%s: filling the job queue with the engine held off", name);
    engine_ready <= 1'b0;
    for (int k = 0; k < 9; k++) begin
      job = random_job();
      job.antenna = ANTENNA_W'(k % NUM_ANTENNAS);
      push_job(job);
      if (k < 8) pushed.push_back(job);
      wait_cycles(2);
    end
    wait_cycles(4);
    check(refused_events == 1, $sformatf("%0d refusals, expected 1", refused_events));
    check(status.job_refused_count == 1, $sformatf("refused count %0d", status.job_refused_count));
    check(status.job_level == 8, $sformatf("queue level %0d, expected 8", status.job_level));
    check(acq_hint.valid && acq_hint.antenna == pushed[0].antenna, "hint gives the first job's antenna");
    $display("%s: releasing the engine", name);
    engine_ready <= 1'b1;
    wait_cycles(200);
    check(jobs_seen.size() == 8, $sformatf("%0d jobs reached the engine, expected 8", jobs_seen.size()));
    for (int k = 0; k < jobs_seen.size() && k < 8; k++) begin
      check(jobs_seen[k] == pushed[k], $sformatf("job %0d differs from its push", k));
    end
    check(status.job_level == 0, "queue empties");
    check(!acq_hint.valid, "hint drops with no job waiting");
  endtask

  // Start a channel by host command and return its generation
  task automatic host_start(int channel, bit reacquire, output gen_t generation, input int antenna = -1);
    host_cmd_t cmd;
    int first_seen;
    cmd = random_start(channel);
    if (antenna >= 0) cmd.antenna = ANTENNA_W'(antenna);
    cmd.loop_cfg.reacquire = reacquire;
    cmd.loop_cfg.stream_mode = 1'b0;
    first_seen = lane_seen.size();
    send_cmd(cmd);
    wait_idle();
    generation = '0;
    for (int k = first_seen; k < lane_seen.size(); k++) begin
      if (lane_seen[k].channel == channel) generation = lane_seen[k].gen;
    end
  endtask

  // Test: host starts against the exact integer model, with wraps and offset limits
  localparam longint DELTA_LIMIT = 64'sd1 <<< 24;

  task automatic exact_start(int channel, longint delta, int shape, output bit accepted);
    host_cmd_t cmd;
    phase_t phase;
    lane_seen_t seen;
    int first_seen;
    int errors_before;
    longint offset;
    if (status.active[channel]) begin
      send_cmd(blank_cmd(HOST_CMD_STOP, channel));
      wait_idle();
    end
    cmd = random_start(channel);
    case (shape)
      0: cmd.ref_chip = CHIP_IDX_W'(PRIMARY_LEN - 1 - $urandom_range(3));
      1: cmd.ref_chip = CHIP_IDX_W'($urandom_range(3));
      2: cmd.ref_sec_idx = SEC_IDX_W'(SECONDARY_LEN - 1);
      3: cmd.ref_sec_idx = '0;
      4: cmd.carr_rate = 32'sh8000_0000;
      5: cmd.carr_rate = 32'sh7FFF_FFFF;
      6: cmd.carr_rate = -$signed(32'(1540 * $urandom_range(1, 4000)));
      7: cmd.carr_rate = $signed(32'(1540 * $urandom_range(1, 4000)));
      8: cmd.ref_code_frac = 32'hFFFF_FFFF;
      9: cmd.ref_code_frac = 32'h0;
      default: ;
    endcase
    cmd.ref_sample = sample_now - SAMPLE_N_W'(delta);
    first_seen = lane_seen.size();
    errors_before = error_events;
    send_cmd(cmd);
    wait_idle();
    accepted = (lane_seen.size() == first_seen + 1);
    if (!accepted) begin
      check(error_events == errors_before + 1, $sformatf("refused start with offset %0d counted", delta));
      return;
    end
    seen = lane_seen[first_seen];
    offset = signed48(seen.apply - cmd.ref_sample);
    phase = handoff_model(longint'(cmd.carr_rate), offset, longint'(cmd.ref_chip), longint'(cmd.ref_code_frac),
                          longint'(cmd.ref_sec_idx));
    check(
        seen.payload.nco.chip_idx == CHIP_IDX_W'(phase.chip) && seen.payload.nco.code_frac == CODE_FRAC_W'(phase.frac) &&
          seen.payload.nco.ms_idx == MS_IDX_W'(phase.ms) && seen.payload.nco.sec_idx == SEC_IDX_W'(phase.sec) &&
          seen.payload.nco.code_rate == CODE_RATE_W'(phase.code_rate) && seen.payload.nco.carr_rate == cmd.carr_rate,
        $sformatf(
        "start at offset %0d: chip %0d frac %h ms %0d sec %0d, expected %0d %h %0d %0d",
        offset,
        seen.payload.nco.chip_idx,
        seen.payload.nco.code_frac,
        seen.payload.nco.ms_idx,
        seen.payload.nco.sec_idx,
        phase.chip,
        phase.frac,
        phase.ms,
        phase.sec
        ));
    begin
      real expect_real;
      real got_real;
      real diff;
      expect_real = handoff_real(
          longint'(cmd.carr_rate),
          offset,
          longint'(cmd.ref_chip),
          longint'(cmd.ref_code_frac),
          longint'(cmd.ref_sec_idx)
      );
      got_real = real'(phase.sec) * real'(PRIMARY_LEN) + real'(phase.chip) + real'(phase.frac) / TWO_32;
      diff = got_real - expect_real;
      if (diff > 0.5 * PRIMARY_LEN * SECONDARY_LEN) diff = diff - PRIMARY_LEN * SECONDARY_LEN;
      if (diff < -0.5 * PRIMARY_LEN * SECONDARY_LEN) diff = diff + PRIMARY_LEN * SECONDARY_LEN;
      check(diff < 0.02 && diff > -0.02, $sformatf("integer and floating-point models differ by %f chips", diff));
    end
  endtask

  function automatic longint signed48(sample_n_t value);
    return longint'({{16{value[SAMPLE_N_W-1]}}, value});
  endfunction

  task automatic test_handoff_exact();
    bit accepted;
    int starts;
    longint period_samples;
    longint offsets[$];
    $display("%s: random offsets", name);
    starts = 0;
    for (int k = 0; k < 200; k++) begin
      longint delta;
      case ($urandom_range(
          5
      ))
        0: delta = longint'($urandom_range(64));
        1: delta = -longint'($urandom_range(64)) - 2000;
        2: delta = longint'($urandom_range(32'hFF_0000));
        3: delta = -longint'($urandom_range(32'hFF_0000));
        default: delta = longint'($urandom_range(32'h1FE_0000)) - longint'(32'hFF_0000);
      endcase
      exact_start(k % NUM_CHANNELS, delta, $urandom_range(12), accepted);
      check(accepted, $sformatf("start at offset %0d refused", delta));
      starts += accepted;
    end
    $display("%s: wrap corners", name);
    period_samples = longint'(PRIMARY_LEN) * SAMPLES_PER_CHIP;
    offsets = '{
        0,
        1,
        -1,
        period_samples,
        -period_samples,
        period_samples + 1,
        2 * period_samples,
        longint'(CHIPS_PER_MS) * SAMPLES_PER_CHIP
    };
    foreach (offsets[k]) begin
      for (int shape = 0; shape < 10; shape++) begin
        exact_start((k * 10 + shape) % NUM_CHANNELS, offsets[k], shape, accepted);
        starts += accepted;
      end
    end
    $display("%s: offsets past the limit", name);
    exact_start(1, DELTA_LIMIT * 4, 12, accepted);
    check(!accepted, "offset far past the limit refused");
    exact_start(2, -DELTA_LIMIT * 4, 12, accepted);
    check(!accepted, "negative offset far past the limit refused");
    exact_start(3, DELTA_LIMIT - 4000, 12, accepted);
    check(accepted, "offset just inside the limit taken");
    $display("%s: %0d starts checked bit for bit", name, starts);
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));
  endtask

  // Test: results are handed off to free or named channels
  task automatic test_handoff();
    acq_result_t result;
    acq_job_t job;
    mgr_event_t head;
    bit valid;
    int starts;
    int frac_list[4] = '{0, 1, 128, 255};
    $display("%s: handing off %0d results", name, NUM_CHANNELS);
    engine_ready <= 1'b1;
    handoff_cfg  <= handoff_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    wait_cycles(2);
    starts = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      int q;
      int d;
      int first_seen;
      sample_n_t n0;
      job = random_job();
      job.handoff = 1'b1;
      job.auto_assign = 1'b1;
      job.antenna = ANTENNA_W'($urandom_range(NUM_ANTENNAS - 1));
      q = (k % 4 == 0) ? (k % 8 == 0 ? 0 : CODE_PHASES - 1) : $urandom_range(CODE_PHASES - 1);
      d = $urandom_range(200) - 100;
      n0 = sample_now - SAMPLE_N_W'($urandom_range(3_000_000));
      first_seen = lane_seen.size();
      result = make_result(job, 1'b1, q, d, n0, frac_list[k%4]);
      send_result(result);
      wait_idle();
      check(lane_seen.size() == first_seen + 1, $sformatf(
            "result %0d gave %0d lane commands", k, lane_seen.size() - first_seen));
      if (lane_seen.size() == first_seen + 1) begin
        check(lane_seen[first_seen].channel == k, $sformatf(
              "result %0d started channel %0d, expected the lowest free", k, lane_seen[first_seen].channel));
        check_start(lane_seen[first_seen], result, $sformatf("result %0d", k));
        starts++;
      end
      if (loop_seen.size() > 0) begin
        loop_cmd_t init;
        init = loop_seen[$];
        check(
            init.kind == LOOP_ITEM_INIT && init.sec_code == job.sec_code && init.cfg == handoff_cfg.loop_cfg &&
              init.start_sample == lane_seen[$].apply,
            $sformatf("result %0d: loop init", k));
      end
      pop_event(head, valid);
      check(valid && head.kind == MGR_EVENT_RESULT && head.result == result, $sformatf("result %0d: result event", k));
      pop_event(head, valid);
      check(valid && head.kind == MGR_EVENT_STARTED && int'(head.channel) == k, $sformatf("result %0d: started event", k
            ));
    end
    $display("%s: %0d channels started from results", name, starts);

    // No free channel left
    job = random_job();
    job.handoff = 1'b1;
    job.auto_assign = 1'b1;
    send_result(make_result(job, 1'b1, 100, 3, sample_now - 1000, 0));
    wait_idle();
    pop_event(head, valid);
    pop_event(head, valid);
    check(valid && head.kind == MGR_EVENT_NO_CHANNEL, "a result with no free channel gives NO_CHANNEL");

    // A failing result and a result without handoff start nothing
    begin
      int first_seen;
      first_seen = lane_seen.size();
      send_cmd(blank_cmd(HOST_CMD_RELEASE, 5));
      wait_idle();
      job.handoff = 1'b1;
      job.auto_assign = 1'b0;
      job.channel = 5;
      send_result(make_result(job, 1'b0, 100, 3, sample_now - 1000, 0));
      job.handoff = 1'b0;
      send_result(make_result(job, 1'b1, 100, 3, sample_now - 1000, 0));
      wait_idle();
      check(lane_seen.size() == first_seen + 1, "only the release reaches the lane");
      job.handoff = 1'b1;
      result = make_result(job, 1'b1, 4000, -7, sample_now - 5000, 77);
      send_result(result);
      wait_idle();
      check(lane_seen.size() == first_seen + 2 && lane_seen[$].channel == 5, "a named channel is started");
      if (lane_seen.size() == first_seen + 2) check_start(lane_seen[$], result, "named");
    end
  endtask

  // Test: eight handoffs to one lane in a burst, none late
  task automatic test_handoff_burst();
    acq_result_t results[8];
    int first_seen;
    $display("%s: eight results for the channels of lane 0", name);
    engine_ready <= 1'b1;
    first_seen = lane_seen.size();
    for (int k = 0; k < 8; k++) begin
      acq_job_t job;
      job = random_job();
      job.handoff = 1'b1;
      job.auto_assign = 1'b0;
      job.channel = channel_t'(k);
      results[k] = make_result(
          job,
          1'b1,
          $urandom_range(
              CODE_PHASES - 1
          ),
          $urandom_range(
              160
          ) - 80,
          sample_now - SAMPLE_N_W'($urandom_range(
              2_000_000
          )),
          $urandom_range(
              255)
      );
      send_result(results[k]);
    end
    wait_idle();
    check(lane_seen.size() == first_seen + 8, $sformatf("%0d starts, expected 8", lane_seen.size() - first_seen));
    for (int k = first_seen; k < lane_seen.size(); k++) begin
      int ch;
      ch = lane_seen[k].channel;
      if (ch < 8) check_start(lane_seen[k], results[ch], $sformatf("burst channel %0d", ch));
      if (k > first_seen)
        $display(
            "%s: start %0d applies %0d samples after the one ahead of it",
            name,
            k - first_seen,
            longint'(lane_seen[k].apply - lane_seen[k-1].apply)
        );
    end
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));
    check(dut.u_cmd.lane_free[0] - lane_seen[first_seen].taken < 8 * 64, "the burst fits its bound");
  endtask

  // Engine model: answer every job after a short search, passing when asked
  bit answer_pass[NUM_CHANNELS];
  int fails_left[NUM_CHANNELS];
  int answered = 0;
  int block_misses = 0;
  int hold_channel = -1;

  task automatic answer_jobs(int count, int limit);
    int waited;
    waited = 0;
    while (answered < count && waited < limit) begin
      if (jobs_seen.size() > answered) begin
        acq_job_t job;
        sample_n_t n0;
        longint q;
        int block;
        int first;
        int last;
        bit covered;
        real phase;
        job = jobs_seen[answered];
        while (job_window.size() <= answered) @(posedge clk);
        n0 = job_window[answered];
        phase = true_phase(int'(job.channel), n0);
        q = longint'(phase * 4.0);
        block = int'(q / NUM_HYPOTHESES);
        first = int'(job.first_block);
        last = int'(job.last_block);
        covered = (first <= last) ? (block >= first && block <= last) : (block >= first || block <= last);
        if (!covered) block_misses++;

        // Hold the result of one channel until a newer window is frozen, when a test asks for it
        if (job.reacq && int'(job.channel) == hold_channel) begin
          int held;
          held = 0;
          while (freeze_samples.size() < 2 && held < 4 * SPAN * CYCLES_PER_SAMPLE) begin
            @(posedge clk);
            held++;
          end
          hold_channel = -1;
        end
        wait_cycles(500);
        if (fails_left[job.channel] > 0) begin
          fails_left[job.channel]--;
          send_result(make_result(job, 1'b0, int'(q), int'(job.centre_doppler), n0, 0));
        end else begin
          send_result(make_result(job, answer_pass[job.channel], int'(q), int'(job.centre_doppler), n0, 0));
        end
        answered++;
      end else begin
        @(posedge clk);
        waited++;
      end
    end
  endtask

  // Code phase of a tracked channel, from its last epoch and rate
  sample_n_t true_epoch[NUM_CHANNELS];
  logic signed [31:0] true_rate[NUM_CHANNELS];

  function automatic real true_phase(int channel, sample_n_t n);
    real rate;
    real phase;
    rate  = (real'(CODE_RATE_NOMINAL) + real'(floor_div(longint'(true_rate[channel]), 1540))) / TWO_32;
    phase = real'(sample_diff(n, true_epoch[channel])) * rate;
    phase = phase - real'(PRIMARY_LEN) * $floor(phase / real'(PRIMARY_LEN));
    return phase;
  endfunction

  // Test: every channel loses lock at once and is reacquired or released
  task automatic test_reacq_all();
    gen_t generation[NUM_CHANNELS];
    int starts[NUM_CHANNELS];
    int stops[NUM_CHANNELS];
    int jobs_per_channel[NUM_CHANNELS];
    int first_seen;
    int waiting;
    $display("%s: starting %0d channels with reacquisition set", name, NUM_CHANNELS);
    reacq_cfg <= '{
        coarse_bins: 4'd3,
        noncoh_count: 3'd2,
        power_shift: 5'd4,
        retries: 4'd0,
        t1: 16'h0300,
        t2: 16'h0180
    };
    engine_ready <= 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      // Channel 0 is searched first, on the antenna that the idle engine has been capturing
      host_start(c, 1'b1, generation[c], (c == 0) ? 0 : -1);
      answer_pass[c] = (c % 3 != 2);
    end
    first_seen = lane_seen.size();
    $display("%s: loss of lock on every channel", name);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      true_epoch[c] = sample_now - SAMPLE_N_W'($urandom_range(409_200));
      true_rate[c]  = $signed(32'($urandom_range(600_000))) - 32'sd300_000;
      send_loss(c, generation[c], true_epoch[c], true_rate[c]);
    end
    wait_cycles(20);
    check(status.reacq_pending == MAX_CHANNELS'({NUM_CHANNELS{1'b1}}), $sformatf(
          "reacquisition bitmap %h", status.reacq_pending));
    answered = 0;
    engine_ready <= 1'b1;
    answer_jobs(NUM_CHANNELS, 20_000_000);
    wait_idle();
    foreach (starts[c]) begin
      starts[c] = 0;
      stops[c] = 0;
      jobs_per_channel[c] = 0;
    end
    foreach (jobs_seen[k]) begin
      if (int'(jobs_seen[k].channel) < NUM_CHANNELS) jobs_per_channel[jobs_seen[k].channel]++;
      check(
          jobs_seen[k].reacq && jobs_seen[k].gen == generation[jobs_seen[k].channel] &&
            jobs_seen[k].handoff && !jobs_seen[k].auto_assign,
          $sformatf("reacquisition job %0d fields", k));
    end
    for (int k = first_seen; k < lane_seen.size(); k++) begin
      if (lane_seen[k].payload.op == CMD_START) starts[lane_seen[k].channel]++;
      if (lane_seen[k].payload.op == CMD_STOP) stops[lane_seen[k].channel]++;
    end
    waiting = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (jobs_per_channel[c] != 1) waiting++;
      if (answer_pass[c] && starts[c] != 1) waiting++;
      if (!answer_pass[c] && stops[c] != 1) waiting++;
    end
    check(waiting == 0, $sformatf("%0d channels searched, restarted or released wrongly", waiting));
    check(status.reacq_pending == '0, $sformatf("bitmap %h left after the searches", status.reacq_pending));
    check(block_misses == 0, $sformatf("%0d searches missed the channel's code phase", block_misses));

    // Every search narrow, on the frozen window or on a capture complete at the take
    begin
      int narrow;
      int reused;
      int wrong;
      narrow = 0;
      reused = 0;
      wrong  = 0;
      foreach (jobs_seen[k]) begin
        bit full;
        full = (jobs_seen[k].first_block == 0) && (int'(jobs_seen[k].last_block) == ACQ_BLOCKS - 1);
        if (!full) narrow++;
        if (job_reused[k]) reused++;
        if (job_waited[k]) wrong++;
      end
      check(narrow == jobs_seen.size(), $sformatf("%0d of %0d searches narrow", narrow, jobs_seen.size()));
      check(reused == jobs_seen.size() - freeze_samples.size(), $sformatf(
            "%0d searches reused the frozen window, %0d froze one", reused, freeze_samples.size()));
      check(freeze_samples.size() <= 1 + NUM_ANTENNAS, $sformatf(
            "%0d windows frozen, expected at most one and one for each antenna", freeze_samples.size()));
      check(wrong == 0, $sformatf("%0d searches waited in the engine for their capture", wrong));
      check(reuse_misses == 0, $sformatf("%0d reuse jobs found no frozen window", reuse_misses));
      $display("%s: %0d narrow searches, %0d on the frozen window, %0d windows frozen", name, narrow, reused,
               freeze_samples.size());
    end
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));

    // Every event enters the queue or is counted as dropped, with nothing popped
    wait_cycles(20);
    check(status.event_valid && int'(status.event_drop_count) + event_pushes == 3 * NUM_CHANNELS, $sformatf(
          "%0d events queued and %0d dropped, expected %0d in all",
          event_pushes,
          status.event_drop_count,
          3 * NUM_CHANNELS
          ));
    $display("%s: %0d searches, %0d restarts", name, jobs_seen.size(), lane_seen.size() - first_seen);
  endtask

  // Test: stop or release while a reacquisition waits or searches, and stale results
  task automatic test_reacq_stop();
    gen_t generation[4];
    int first_seen;
    acq_job_t job;
    $display("%s: stop while queued", name);
    engine_ready <= 1'b0;
    for (int c = 0; c < 4; c++) host_start(c, 1'b1, generation[c], 0);
    // Lose lock before the window that the first search freezes, so the second search shares it
    for (int c = 0; c < 4; c++) begin
      true_epoch[c]  = sample_now - SAMPLE_N_W'(SPAN + 1000);
      true_rate[c]   = 32'sd1000;
      answer_pass[c] = 1'b1;
    end
    send_loss(0, generation[0], true_epoch[0], true_rate[0]);
    send_loss(1, generation[1], true_epoch[1], true_rate[1]);
    wait_cycles(10);
    send_cmd(blank_cmd(HOST_CMD_STOP, 0));
    send_cmd(blank_cmd(HOST_CMD_RELEASE, 1));
    wait_idle();
    check(status.reacq_pending[1:0] == 2'b00, "stop and release clear the bit");
    engine_ready <= 1'b1;
    wait_cycles(300);
    check(jobs_seen.size() == 0, $sformatf("%0d searches issued for stopped channels", jobs_seen.size()));

    $display("%s: stop while the search runs", name);
    send_loss(2, generation[2], true_epoch[2], true_rate[2]);
    send_loss(3, generation[3], true_epoch[3], true_rate[3]);
    wait_cycles(400);
    check(jobs_seen.size() == 2, $sformatf("%0d searches, expected 2", jobs_seen.size()));
    send_cmd(blank_cmd(HOST_CMD_STOP, 2));
    send_cmd(blank_cmd(HOST_CMD_RELEASE, 3));
    wait_idle();
    check(status.reacq_pending[3:2] == 2'b00, "stop and release clear the search");
    first_seen = lane_seen.size();
    foreach (jobs_seen[k]) begin
      job = jobs_seen[k];
      send_result(make_result(job, 1'b1, 400, int'(job.centre_doppler), sample_now - 1000, 0));
      send_result(make_result(job, 1'b0, 400, int'(job.centre_doppler), sample_now - 1000, 0));
    end
    wait_idle();
    check(lane_seen.size() == first_seen, $sformatf(
          "%0d lane commands from stale results", lane_seen.size() - first_seen));
    check(status.active[3:0] == 4'b0000, "stopped channels stay stopped");
  endtask

  // Test: a reacquisition after a host job that waited for its capture waits for the next capture
  task automatic test_reacq_capture();
    gen_t generation;
    acq_job_t job;
    sample_n_t second_freeze;
    bit full;
    $display("%s: two host jobs back to back, the second waiting for two snapshots", name);
    reacq_cfg <= '{
        coarse_bins: 4'd1,
        noncoh_count: 3'd2,
        power_shift: 5'd2,
        retries: 4'd0,
        t1: 16'h0300,
        t2: 16'h0180
    };
    engine_ready <= 1'b0;
    host_start(0, 1'b1, generation, 0);
    job = random_job();
    job.antenna = '0;
    job.new_snapshot = 1'b1;
    job.noncoh_count = 3'd1;
    push_job(job);
    job.noncoh_count = 3'd2;
    push_job(job);
    wait_cycles(20);
    engine_ready <= 1'b1;
    while (jobs_seen.size() < 2) @(posedge clk);

    // Lose lock after the second job's window has started, so that a window of two snapshots on it
    // cannot be reused
    wait_cycles(20 * CYCLES_PER_SAMPLE);
    $display("%s: loss of lock while the second job waits for its capture", name);
    true_epoch[0]  = sample_now - 10;
    true_rate[0]   = 32'sd2000;
    answer_pass[0] = 1'b1;
    send_loss(0, generation, true_epoch[0], true_rate[0]);
    while (freeze_samples.size() < 2) @(posedge clk);
    second_freeze = freeze_samples[1];
    check(job_waited[1], "the second host job waited for its capture");
    while (jobs_seen.size() < 3) @(posedge clk);
    full = (jobs_seen[2].first_block == 0) && (int'(jobs_seen[2].last_block) == ACQ_BLOCKS - 1);
    check(jobs_seen[2].reacq && jobs_seen[2].channel == 0, "reacquisition job for channel 0");
    check(sample_diff(jobs_taken[2], second_freeze) >= 2 * SPAN, $sformatf(
          "reacquisition taken %0d samples after the freeze, before the capture of %0d was complete",
          sample_diff(
              jobs_taken[2], second_freeze
          ),
          2 * SPAN
          ));
    check(jobs_seen[2].new_snapshot && !full && !job_waited[2], $sformatf(
          "search of blocks %0d to %0d, new snapshot %0d, waited %0d: expected a narrow search of a complete capture",
          jobs_seen[2].first_block,
          jobs_seen[2].last_block,
          jobs_seen[2].new_snapshot,
          job_waited[2]
          ));
    answered = 2;
    answer_jobs(3, 200_000);
    check(block_misses == 0, "the search covers the channel's code phase");
  endtask

  // Blocks that the bench expects around the true phase at n0, or -1 near a block edge
  function automatic int expected_centre(int channel, sample_n_t n0);
    longint q;
    q = longint'(true_phase(channel, n0) * 4.0);
    if (q % NUM_HYPOTHESES < 8 || q % NUM_HYPOTHESES > NUM_HYPOTHESES - 8) return -1;
    return int'(q / NUM_HYPOTHESES);
  endfunction

  function automatic bit narrow_around(acq_job_t job, int centre);
    if (centre < 0) return 1'b1;
    return int'(job.first_block) == (centre + ACQ_BLOCKS - 1) % ACQ_BLOCKS &&
        int'(job.last_block) == (centre + 1) % ACQ_BLOCKS;
  endfunction

  function automatic bit is_full(acq_job_t job);
    return (job.first_block == 0) && (int'(job.last_block) == ACQ_BLOCKS - 1);
  endfunction

  // Find a channel's reacquisition job, passing over host jobs whose random channel field matches
  function automatic int job_of(int channel, int nth = 0);
    foreach (jobs_seen[k]) begin
      if (jobs_seen[k].reacq && int'(jobs_seen[k].channel) == channel) begin
        if (nth == 0) return k;
        nth--;
      end
    end
    return -1;
  endfunction

  // Freeze a window with a host job and return its n0 for one snapshot
  task automatic freeze_with_host_job(output sample_n_t n0);
    acq_job_t job;
    int freezes_before;
    job = random_job();
    job.antenna = '0;
    job.new_snapshot = 1'b1;
    job.noncoh_count = 3'd1;
    job.handoff = 1'b0;
    freezes_before = freeze_samples.size();
    engine_ready <= 1'b1;
    push_job(job);
    while (freeze_samples.size() == freezes_before) @(posedge clk);
    engine_ready <= 1'b0;
    n0 = job_window[job_window.size()-1];
    wait_cycles(20);
    answered = jobs_seen.size();
    send_result(make_result(jobs_seen[jobs_seen.size()-1], 1'b0, 0, 0, n0, 0));
    wait_idle();
  endtask

  // Check the searches of channels 0 to 2, lost before the window n0, and channel 3, lost after it
  task automatic check_shared_window(sample_n_t n0);
    int k;

    // Check channels lost before the window reuse it
    for (int c = 0; c < 3; c++) begin
      k = job_of(c);
      if (k < 0) begin
        check(1'b0, $sformatf("no search for channel %0d", c));
        continue;
      end
      check(!jobs_seen[k].new_snapshot && job_reused[k] && job_window[k] == n0, $sformatf(
            "channel %0d lost at %h before the window: new snapshot %0d, reused %0d, n0 %h",
            c,
            true_epoch[c],
            jobs_seen[k].new_snapshot,
            job_reused[k],
            job_window[k]
            ));
      if (c < 2)
        check(narrow_around(jobs_seen[k], expected_centre(c, n0)), $sformatf(
              "channel %0d, age %0d: blocks %0d to %0d, expected three around %0d",
              c,
              sample_diff(
                  n0, true_epoch[c]
              ),
              jobs_seen[k].first_block,
              jobs_seen[k].last_block,
              expected_centre(
                  c, n0
              )
              ));
      else
        check(is_full(jobs_seen[k]), $sformatf(
              "channel %0d, age %0d: blocks %0d to %0d, expected every block",
              c,
              sample_diff(
                  n0, true_epoch[c]
              ),
              jobs_seen[k].first_block,
              jobs_seen[k].last_block
              ));
    end

    // The channel lost after the window waits for the next capture
    k = job_of(3);
    if (k < 0) begin
      check(1'b0, "no search for channel 3");
    end else begin
      check(jobs_seen[k].new_snapshot && !job_waited[k] && freeze_samples.size() == 2, $sformatf(
            "channel 3 lost at %h after the window: new snapshot %0d, waited %0d, %0d freezes",
            true_epoch[3],
            jobs_seen[k].new_snapshot,
            job_waited[k],
            freeze_samples.size()
            ));
      check(sample_diff(jobs_taken[k], freeze_samples[0]) >= SPAN, $sformatf(
            "channel 3 searched %0d samples after the freeze, before the capture was complete",
            sample_diff(
                jobs_taken[k], freeze_samples[0]
            )
            ));
      check(narrow_around(jobs_seen[k], expected_centre(3, job_window[k])), $sformatf(
            "channel 3: blocks %0d to %0d on the new window", jobs_seen[k].first_block, jobs_seen[k].last_block));
    end
  endtask

  // Test: channels lost before the frozen window share it, a later loss waits for the next capture
  task automatic test_reacq_share();
    localparam longint AGE_LIMIT = longint'(1) << 24;
    gen_t generation[6];
    sample_n_t n0;
    int k;
    $display("%s: a host job freezes a window", name);
    reacq_cfg <= '{
        coarse_bins: 4'd1,
        noncoh_count: 3'd1,
        power_shift: 5'd2,
        retries: 4'd0,
        t1: 16'h0300,
        t2: 16'h0180
    };
    engine_ready <= 1'b0;
    for (int c = 0; c < 6; c++) begin
      host_start(c, 1'b1, generation[c], 0);
      true_rate[c]   = $signed(32'($urandom_range(600_000))) - 32'sd300_000;
      answer_pass[c] = 1'b1;
    end
    clear_seen();
    freeze_with_host_job(n0);
    $display("%s: window n0 %0d, losses before it, at both sides of the age limit, and after it", name, n0);
    true_epoch[0] = n0 - 5000;
    true_epoch[1] = n0 - SAMPLE_N_W'(AGE_LIMIT - 1000);
    true_epoch[2] = n0 - SAMPLE_N_W'(AGE_LIMIT + 1000);
    true_epoch[3] = n0 + 1000;
    for (int c = 0; c < 4; c++) send_loss(c, generation[c], true_epoch[c], true_rate[c]);
    engine_ready <= 1'b1;
    answer_jobs(5, 20_000_000);
    wait_idle();
    check(jobs_seen.size() == 5, $sformatf("%0d searches, expected the host job and 4", jobs_seen.size()));
    check_shared_window(n0);
    check(block_misses == 0, $sformatf("%0d searches missed the channel's code phase", block_misses));
    check(reuse_misses == 0, $sformatf("%0d reuse jobs found no frozen window", reuse_misses));

    $display("%s: the frozen window is replaced before the take of a reuse job", name);
    generation[4] = dut.gen[4];
    true_epoch[4] = frozen_last_n0 - 5000;
    k = jobs_seen.size();
    send_loss(4, generation[4], true_epoch[4], true_rate[4]);
    @(posedge clk iff dut.reacq_pick);
    engine_ready <= 1'b0;
    model_move_window();
    wait_cycles(40);
    engine_ready <= 1'b1;
    answer_jobs(k + 1, 20_000_000);
    wait_idle();
    check(jobs_seen.size() == k + 1 && jobs_seen[k].channel == 4, "one search for channel 4");
    if (jobs_seen.size() == k + 1)
      check(jobs_seen[k].new_snapshot && is_full(jobs_seen[k]), $sformatf(
            "channel 4: new snapshot %0d, blocks %0d to %0d, expected a full search of a new capture",
            jobs_seen[k].new_snapshot,
            jobs_seen[k].first_block,
            jobs_seen[k].last_block
            ));
    check(reuse_misses == 0, $sformatf("%0d reuse jobs found no frozen window", reuse_misses));
    check(status.reacq_pending == '0, $sformatf("bitmap %h left after the searches", status.reacq_pending));
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));
  endtask

  // Test: retries on later windows, release after the last, stop and generation change in flight
  task automatic test_reacq_retry();
    gen_t generation[4];
    sample_n_t n0;
    int first_seen;
    int count;
    int k;
    $display("%s: two channels lost before the frozen window, with two retries", name);
    reacq_cfg <= '{
        coarse_bins: 4'd1,
        noncoh_count: 3'd1,
        power_shift: 5'd2,
        retries: 4'd2,
        t1: 16'h0300,
        t2: 16'h0180
    };
    engine_ready <= 1'b0;
    for (int c = 0; c < 4; c++) begin
      host_start(c, 1'b1, generation[c], 0);
      true_rate[c]   = $signed(32'($urandom_range(600_000))) - 32'sd300_000;
      answer_pass[c] = 1'b1;
      fails_left[c]  = 0;
    end
    clear_seen();
    freeze_with_host_job(n0);
    first_seen = lane_seen.size();
    fails_left[0] = 3;
    fails_left[1] = 1;
    for (int c = 0; c < 2; c++) begin
      true_epoch[c] = n0 - SAMPLE_N_W'(5000 * (c + 1));
      send_loss(c, generation[c], true_epoch[c], true_rate[c]);
    end
    engine_ready <= 1'b1;
    answer_jobs(6, 30_000_000);
    wait_idle();
    check(jobs_seen.size() == 6, $sformatf("%0d searches, expected the host job, 3 and 2", jobs_seen.size()));
    for (int c = 0; c < 2; c++) begin
      sample_n_t previous;
      previous = n0 - 1;
      count = 0;
      for (int nth = 0; job_of(c, nth) >= 0; nth++) begin
        k = job_of(c, nth);
        count++;
        check(sample_after(job_window[k], previous), $sformatf(
              "channel %0d search %0d on a window at %0d, not after the failed one at %0d",
              c,
              nth,
              job_window[k],
              previous
              ));
        check(!job_waited[k] && !is_full(jobs_seen[k]), $sformatf(
              "channel %0d search %0d: waited %0d, blocks %0d to %0d",
              c,
              nth,
              job_waited[k],
              jobs_seen[k].first_block,
              jobs_seen[k].last_block
              ));
        previous = job_window[k];
      end
      check(count == ((c == 0) ? 3 : 2), $sformatf("channel %0d searched %0d times", c, count));
    end
    count = 0;
    for (int j = first_seen; j < lane_seen.size(); j++) begin
      if (lane_seen[j].channel == 0) check(lane_seen[j].payload.op == CMD_STOP, "channel 0 is only stopped");
      if (lane_seen[j].channel == 1 && lane_seen[j].payload.op == CMD_START) count++;
    end
    check(!status.active[0] && !dut.allocated[0], "channel 0 released after its last retry");
    check(status.active[1] && count == 1, $sformatf("channel 1 restarted %0d times after its retry", count));
    check(block_misses == 0, $sformatf("%0d searches missed the channel's code phase", block_misses));
    check(reuse_misses == 0, $sformatf("%0d reuse jobs found no frozen window", reuse_misses));

    $display("%s: stop of a channel whose reuse job waits for the engine", name);
    generation[2] = dut.gen[2];
    true_epoch[2] = frozen_last_n0 - 5000;
    k = jobs_seen.size();
    first_seen = lane_seen.size();
    send_loss(2, generation[2], true_epoch[2], true_rate[2]);
    @(posedge clk iff dut.reacq_pick);
    engine_ready <= 1'b0;
    while (!acq_jobs.valid) @(posedge clk);
    send_cmd(blank_cmd(HOST_CMD_STOP, 2));
    wait_cycles(40);
    check(status.reacq_pending[2] == 1'b0, "stop clears the request");
    engine_ready <= 1'b1;
    while (jobs_seen.size() == k) @(posedge clk);
    check(jobs_seen[k].channel == 2 && !jobs_seen[k].new_snapshot && jobs_seen[k].gen == generation[2],
          "the queued reuse job goes to the engine with the old generation");
    answered = k;
    answer_jobs(k + 1, 200_000);
    wait_idle();
    check(jobs_seen.size() == k + 1, "no retry after the stop");
    check(lane_seen.size() == first_seen + 1 && lane_seen[first_seen].payload.op == CMD_STOP,
          "the stale result starts nothing");

    $display("%s: generation change between the freeze and the result", name);
    generation[3] = dut.gen[3];
    true_epoch[3] = sample_now - 10;
    fails_left[3] = 1;
    k = jobs_seen.size();
    send_loss(3, generation[3], true_epoch[3], true_rate[3]);
    while (jobs_seen.size() == k) @(posedge clk);
    engine_ready <= 1'b0;
    while (freeze_samples.size() == 0 || sample_after(
        jobs_taken[k], freeze_samples[freeze_samples.size()-1]
    ))
      @(posedge clk);
    send_cmd(blank_cmd(HOST_CMD_STOP, 3));
    host_start(3, 1'b1, generation[3], 0);
    first_seen = lane_seen.size();
    answered   = k;
    engine_ready <= 1'b1;
    answer_jobs(k + 1, 200_000);
    wait_idle();
    wait_cycles(2000);
    check(jobs_seen.size() == k + 1, $sformatf(
          "%0d searches after a stale failed result, expected none", jobs_seen.size() - k - 1));
    check(status.active[3] && lane_seen.size() == first_seen, "the restarted channel keeps running");
    check(status.reacq_pending == '0, $sformatf("bitmap %h left", status.reacq_pending));
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));
  endtask

  // Test: host commands, including a rate write
  task automatic test_commands();
    gen_t generation;
    host_cmd_t cmd;
    int first_seen;
    $display("%s: start, rate write, move, stop", name);
    engine_ready <= 1'b0;
    host_start(9, 1'b0, generation);
    check(status.active[9], "channel 9 active");
    cmd = blank_cmd(HOST_CMD_LOOP, 9);
    cmd.rates = 1'b1;
    cmd.carr_rate = 32'sd123456;
    cmd.ref_code_frac = CODE_RATE_NOMINAL + 32'd80;
    cmd.move_sample = sample_now + 500;
    first_seen = loop_seen.size();
    send_cmd(cmd);
    wait_idle();
    check(
        loop_seen.size() == first_seen + 1 && loop_seen[$].kind == LOOP_ITEM_RATES && loop_seen[$].carr_rate == cmd.carr_rate &&
          loop_seen[$].code_rate == cmd.ref_code_frac && loop_seen[$].start_sample == cmd.move_sample &&
          loop_seen[$].gen == generation,
        "rate write reaches the loop engine");
    cmd.rates = 1'b0;
    cmd.loop_cfg.reacquire = 1'b1;
    send_cmd(cmd);
    wait_idle();
    check(loop_seen[$].kind == LOOP_ITEM_SETTINGS && loop_seen[$].cfg == cmd.loop_cfg,
          "settings reach the loop engine");
    if (NUM_ANTENNAS > 1) begin
      cmd = blank_cmd(HOST_CMD_MOVE, 9);
      cmd.move_sample = sample_now + 120;
      first_seen = lane_seen.size();
      send_cmd(cmd);
      wait_idle();
      check(
          lane_seen.size() == first_seen + 1 && lane_seen[$].payload.op == CMD_MOVE &&
            lane_seen[$].apply == cmd.move_sample,
          "move applies at its sample");
    end
    first_seen = error_events;
    send_cmd(blank_cmd(HOST_CMD_START, 9));
    wait_idle();
    check(error_events == first_seen + 1, "start of an active channel is refused");
    send_cmd(blank_cmd(HOST_CMD_RELEASE, 9));
    wait_idle();
    check(!status.active[9] && lane_seen[$].payload.op == CMD_STOP && lane_seen[$].gen == generation + 1'b1,
          "release stops the channel");
    check(late_starts == 0, $sformatf("%0d late commands", late_starts));
  endtask

  // Send a MOVE once n, the sample taken with it, has the given low byte, and give back n
  task automatic send_move(int channel, int low_byte, sample_n_t ahead, output sample_n_t taken,
                           output sample_n_t move_sample);
    host_cmd_t cmd;
    cmd = blank_cmd(HOST_CMD_MOVE, channel);
    @(negedge clk);
    while (!host_cmds.ready || int'(sample_now[7:0]) != low_byte) @(negedge clk);
    taken = sample_now;
    move_sample = sample_now + ahead;
    cmd.move_sample = move_sample;
    host_cmds.valid = 1'b1;
    host_cmds.data = cmd;
    @(posedge clk);
    host_cmds.valid <= 1'b0;
  endtask

  // Test: MOVE window edges at low bytes with and without a borrow, and a MOVE before the port
  task automatic test_move_window();
    localparam int LOW_BYTES[4] = '{8'h00, 8'h3f, 8'hc1, 8'hff};
    localparam int MOVE_MAX_AHEAD = 256;
    localparam longint AHEADS[7] = '{63, 64, 65, 128, 255, 256, -1};
    gen_t generation;
    sample_n_t taken;
    sample_n_t move_sample;
    sample_n_t first_sample;
    int first_seen;
    int first_errors;
    bit expect_ok;
    bit moved;
    int accepted = 0;
    $display("%s: MOVE window edges on %0d antennas", name, NUM_ANTENNAS);
    host_start(5, 1'b0, generation);
    check(status.active[5], "channel 5 active");

    // Walk each lead at each low byte of n
    foreach (LOW_BYTES[b]) begin
      foreach (AHEADS[a]) begin
        first_seen   = lane_seen.size();
        first_errors = error_events;
        send_move(5, LOW_BYTES[b], sample_n_t'(AHEADS[a]), taken, move_sample);
        wait_idle();
        expect_ok = (NUM_ANTENNAS > 1) && (AHEADS[a] >= 64) && (AHEADS[a] < 256);
        moved = lane_seen.size() == first_seen + 1 && lane_seen[$].payload.op == CMD_MOVE &&
            lane_seen[$].apply == move_sample && lane_seen[$].gen == generation && error_events == first_errors;
        if (expect_ok) begin
          check(moved, $sformatf("MOVE %0d ahead of n = %h is accepted at its sample", AHEADS[a], taken));
          accepted++;
          // Let the move apply, so the port is free for the next one
          while (!sample_after(sample_now, move_sample)) @(posedge clk);
        end else begin
          check(lane_seen.size() == first_seen && error_events == first_errors + 1, $sformatf(
                "MOVE %0d ahead of n = %h is refused", AHEADS[a], taken));
        end
      end
    end
    $display("%s: %0d moves accepted", name, accepted);

    // A second MOVE at the same lead waits behind the first one's booking and is refused
    if (NUM_ANTENNAS > 1) begin
      first_seen   = lane_seen.size();
      first_errors = error_events;
      send_move(5, 8'h80, 255, taken, first_sample);
      send_move(5, int'(sample_now[7:0]), 255, taken, move_sample);
      wait_idle();
      check(move_sample <= first_sample + 1, "second MOVE is not after the first one's booking");
      check(
          lane_seen.size() == first_seen + 1 && lane_seen[$].apply == first_sample && error_events == first_errors + 1,
          "MOVE before the booked port is refused");
      while (sample_now <= first_sample) @(posedge clk);
    end

    // A refused MOVE far ahead must not hold back the STOP after it
    first_seen   = lane_seen.size();
    first_errors = error_events;
    send_move(5, int'(sample_now[7:0]), (64'd1 << 40) + 100, taken, move_sample);
    send_cmd(blank_cmd(HOST_CMD_STOP, 5));
    wait_idle();
    check(error_events == first_errors + 1, "MOVE 2^40 + 100 ahead is refused");
    check(
        lane_seen.size() == first_seen + 1 && lane_seen[$].payload.op == CMD_STOP &&
            lane_seen[$].apply - taken < sample_n_t'(MOVE_MAX_AHEAD),
        $sformatf("STOP after it applies %0d samples after n", longint'(lane_seen[$].apply - taken)));
    check(late_starts == 0, $sformatf("%0d late commands", late_starts));
  endtask

  // Test: reset in mid-traffic, then a command and a push in the first cycle after it
  task automatic test_reset();
    gen_t generation;
    host_cmd_t cmd;
    acq_job_t job;
    $display("%s: traffic before the reset", name);
    engine_ready <= 1'b0;
    host_start(2, 1'b1, generation);
    host_start(3, 1'b0, generation);
    for (int k = 0; k < 5; k++) push_job(random_job());
    send_loss(2, dut.gen[2], sample_now - 50, 32'sd5000);
    fork
      send_cmd(random_start(11));
      push_job(random_job());
    join
    wait_cycles(3);
    $display("%s: reset with commands, jobs and a reacquisition in flight", name);
    rst_n <= 1'b0;

    // The core reset also resets the lanes, so the lane model forgets its loads and registers
    foreach (lane_reg_busy[c]) lane_reg_busy[c] = 1'b0;
    foreach (lane_last_load[l]) lane_last_load[l] = -1000;
    wait_cycles(3);
    check(!host_cmds.ready && !host_jobs.ready && !loss_events.ready && !acq_results.ready, "ports refuse in reset");
    check(!lane_cmd.valid && !loop_cmds.valid && !acq_jobs.valid, "outputs idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    cmd = random_start(4);
    host_cmds.valid = 1'b1;
    host_cmds.data = cmd;
    job = random_job();
    host_jobs.valid = 1'b1;
    host_jobs.data = job;
    #1;
    check(!host_cmds.ready && !host_jobs.ready, "ports refuse in the first cycle after reset");
    @(posedge clk);
    #1;
    check(host_cmds.ready && host_jobs.ready, "ports take the transfer one cycle later");
    @(posedge clk);
    @(negedge clk);
    host_cmds.valid = 1'b0;
    host_jobs.valid = 1'b0;
    lane_seen.delete();
    jobs_seen.delete();
    check(
        status.active == '0 && status.reacq_pending == '0 && status.job_level <= 1 && !status.event_valid &&
          status.job_refused_count == '0,
        "state cleared by the reset");
    engine_ready <= 1'b1;
    wait_idle();
    check(lane_seen.size() == 1 && lane_seen[0].channel == 4 && lane_seen[0].gen == 1,
          "the first command after reset starts its channel with generation 1");
    check(jobs_seen.size() == 1 && jobs_seen[0] == job, "the job held over the first cycle reaches the engine");
    check(late_starts == 0, $sformatf("%0d late commands", late_starts));
  endtask

  // Test: a burst of STARTs to one lane fills the command credits
  localparam int CREDITS = 4;
  localparam int LOAD_SAMPLES = (BUILD_NAME == "survey") ? 49 : 21;

  task automatic test_credit_full();
    host_cmd_t cmds[8];
    longint accepted_at[$];
    int in_flight;
    int accepted_before;
    $display("%s: eight host STARTs to the channels of lane 0", name);
    engine_ready <= 1'b0;
    for (int k = 0; k < 8; k++) begin
      cmds[k] = random_start(k);
      cmds[k].antenna = '0;
      cmds[k].loop_cfg.stream_mode = 1'b0;
    end
    fork
      begin
        for (int k = 0; k < 8; k++) begin
          cmds[k].ref_sample = sample_now;
          send_cmd(cmds[k]);
          accepted_at.push_back(cycle_count);
        end
      end
      begin

        // Look between the lane's first and second load, when every credit is taken
        while (lane_seen.size() < 1) @(posedge clk);
        wait_cycles(FETCH_LOAD_CYCLES / 2);
        in_flight = accepted_at.size() - lane_seen.size();
        $display("%s: %0d commands taken, %0d reached the lane", name, accepted_at.size(), lane_seen.size());
        check(in_flight == CREDITS, $sformatf("%0d commands in flight with the lane held, expected %0d", in_flight,
                                              CREDITS));
        check(host_cmds.valid && !host_cmds.ready, "a command beyond the credits was not held off");
        check(status.cmd_busy, "busy low with commands in flight");

        // Take one command only for each START the lane takes
        accepted_before = accepted_at.size();
        while (lane_seen.size() < 2) @(posedge clk);
        wait_cycles(FETCH_LOAD_CYCLES / 2);
        check(accepted_at.size() == accepted_before + 1, $sformatf(
              "%0d commands taken for one lane load", accepted_at.size() - accepted_before));
      end
    join
    wait_idle();

    // Every START reaches the lane unchanged, in order, one code-fetch interval apart
    check(lane_seen.size() == 8, $sformatf("%0d starts reached the lane, expected 8", lane_seen.size()));
    for (int k = 0; k < lane_seen.size() && k < 8; k++) begin
      check(lane_seen[k].channel == k && lane_seen[k].payload.op == CMD_START && lane_seen[k].gen == 1 &&
                lane_seen[k].payload.nco.carr_rate == cmds[k].carr_rate && lane_seen[k].payload.pilot_code ==
                cmds[k].pilot_code, $sformatf("start %0d reached the lane as channel %0d %s gen %0d", k,
                                              lane_seen[k].channel, lane_seen[k].payload.op.name(), lane_seen[k].gen));
      if (k > 0) begin
        check(longint'(lane_seen[k].apply - lane_seen[k-1].apply) == LOAD_SAMPLES, $sformatf(
              "start %0d applies %0d samples after the one ahead, expected %0d", k,
              longint'(lane_seen[k].apply - lane_seen[k-1].apply), LOAD_SAMPLES));
      end
    end
    check(loop_seen.size() == 8, $sformatf("%0d loop items, expected 8", loop_seen.size()));
    check(status.active == NUM_CHANNELS'(8'hFF), "the eight channels are active");
    check(error_events == 0 && status.cmd_error_count == 0, "a start was refused");
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));
  endtask

  // Host form of a notch event, from the event table of the specification
  function automatic mgr_event_t notch_host_event(notch_event_t notch_data);
    mgr_event_t expected;
    expected = '0;
    expected.kind = MGR_EVENT_NOTCH;
    expected.channel = channel_t'(2 * int'(notch_data.antenna) + int'(notch_data.unit));
    expected.gen = gen_t'(notch_data.notching);
    expected.result.n0 = notch_data.sample_n;
    return expected;
  endfunction

  function automatic notch_event_t random_notch();
    notch_event_t notch_data;
    notch_data.antenna = ANTENNA_W'($urandom_range(NUM_ANTENNAS - 1));
    notch_data.unit = 1'($urandom());
    notch_data.notching = 1'($urandom());
    notch_data.sample_n = {16'($urandom()), 32'($urandom())};
    return notch_data;
  endfunction

  task automatic expect_event(mgr_event_t expected, string what);
    mgr_event_t head;
    bit valid;
    pop_event(head, valid);
    check(valid, $sformatf("%s: no event in the window", what));
    check(head == expected, $sformatf("%s: event kind %0d channel %0d gen %0d n0 %h, expected kind %0d channel %0d gen %0d n0 %h",
                                      what, head.kind, head.channel, head.gen, head.result.n0, expected.kind,
                                      expected.channel, expected.gen, expected.result.n0));
  endtask

  // Test: notch events through the event queue, with drops counted in both places
  task automatic test_notch_event();
    notch_event_t sent[$];
    notch_event_t notch_data;
    acq_job_t job;
    acq_result_t result;
    mgr_event_t expected;
    int drops_before;

    $display("%s: one event of every unit and antenna", name);
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      for (int u = 0; u < NOTCH_UNITS; u++) begin
        for (int state = 0; state < 2; state++) begin
          notch_data = random_notch();
          notch_data.antenna = ANTENNA_W'(a);
          notch_data.unit = 1'(u);
          notch_data.notching = 1'(state);
          send_notch(notch_data);
          wait_cycles(4);
          expect_event(notch_host_event(notch_data), $sformatf("antenna %0d unit %0d state %0d", a, u, state));
        end
      end
    end
    check(notch_pushes == 4 * NUM_ANTENNAS && event_pushes == notch_pushes, $sformatf(
          "%0d notch pulses and %0d event pulses for %0d events", notch_pushes, event_pushes, 4 * NUM_ANTENNAS));
    check(notch_alone == 0, $sformatf("%0d notch pulses without an event pulse", notch_alone));

    $display("%s: a search result and a notch event reaching their holding registers together", name);
    job = random_job();
    job.handoff = 1'b0;
    result = make_result(job, 1'b0, 1000, 0, sample_now - 48'd5000, 0);
    notch_data = random_notch();
    fork
      send_result(result);
      begin
        // Look a step after the negedge, once the result has been offered
        do begin
          @(negedge clk);
          #1;
        end while (!dut.result_event_valid);
        notch.valid = 1'b1;
        notch.event_data = notch_data;
        check(notch.ready, "notch holding register free");
        @(posedge clk);
        notch.valid <= 1'b0;
      end
    join
    wait_cycles(4);
    expected = '0;
    expected.kind = MGR_EVENT_RESULT;
    expected.channel = job.channel;
    expected.gen = job.gen;
    expected.result = result;
    expect_event(expected, "result ahead of the notch");
    expect_event(notch_host_event(notch_data), "notch after the result");

    $display("%s: a full queue and the front end's drop pulses", name);
    drops_before = int'(status.event_drop_count);
    notch_pushes = 0;
    for (int k = 0; k < 6; k++) begin
      notch_data = random_notch();
      send_notch(notch_data);
      if (k < 4) sent.push_back(notch_data);
      wait_cycles(3);
    end
    for (int k = 0; k < 3; k++) begin
      pulse_notch_drop();
      wait_cycles(2);
    end
    fork
      send_notch(random_notch());
      pulse_notch_drop();
    join
    wait_cycles(4);
    check(int'(status.event_drop_count) == drops_before + 7, $sformatf(
          "drop count %0d, expected %0d", status.event_drop_count, drops_before + 7));
    check(notch_pushes == 4, $sformatf("%0d notch pulses for 4 queued events", notch_pushes));
    foreach (sent[k]) expect_event(notch_host_event(sent[k]), $sformatf("queued notch event %0d", k));
    wait_cycles(2);
    check(!status.event_valid, "queue empty after the queued events");
    check(notch_alone == 0, $sformatf("%0d notch pulses without an event pulse", notch_alone));
  endtask

  // Test: the event window reads zero whenever the queue is empty
  bit window_watch = 1'b0;
  int window_stale = 0;

  always @(negedge clk) begin
    if (window_watch && rst_n && !status.event_valid && status.event_head !== '0) window_stale++;
  end

  function automatic acq_result_t random_result(acq_job_t job);
    acq_result_t result;
    logic [$bits(acq_result_t)-1:0] bits;
    bits = '0;
    repeat (($bits(acq_result_t) + 31) / 32) bits = {bits, 32'($urandom())};
    result = acq_result_t'(bits);
    result.job = job;
    result.pass = 1'b0;
    return result;
  endfunction

  task automatic test_event_window();
    acq_job_t job;
    acq_result_t result;
    notch_event_t notch_data;
    mgr_event_t expected[$];
    mgr_event_t entry;

    $display("%s: window after a reset from random storage", name);
    check(!status.event_valid, "event in the window after reset");
    check(status.event_head === '0, $sformatf("event head %h with the queue empty after reset", status.event_head));
    window_watch = 1'b1;
    wait_cycles(20);

    for (int round = 0; round < 3; round++) begin
      int count;
      count = 4 - round;
      $display("%s: round %0d, %0d results and notch events through the queue", name, round, count);
      expected.delete();
      for (int k = 0; k < count; k++) begin
        if ((k + round) % 2 == 0) begin
          job = random_job();
          job.handoff = 1'b0;
          result = random_result(job);
          send_result(result);
          entry = '0;
          entry.kind = MGR_EVENT_RESULT;
          entry.channel = job.channel;
          entry.gen = job.gen;
          entry.result = result;
        end else begin
          notch_data = random_notch();
          send_notch(notch_data);
          entry = notch_host_event(notch_data);
        end
        expected.push_back(entry);
        wait_cycles(4);
      end
      foreach (expected[k]) expect_event(expected[k], $sformatf("round %0d event %0d", round, k));
      wait_cycles(2);
      check(!status.event_valid, $sformatf("round %0d: event left after the last pop", round));
      check(status.event_head === '0, $sformatf("round %0d: event head %h after the last pop", round,
                                                 status.event_head));
      wait_cycles(10);
    end

    window_watch = 1'b0;
    check(window_stale == 0, $sformatf("event head nonzero in %0d cycles with the queue empty", window_stale));
    check(status.event_drop_count == '0, "events dropped");
  endtask

  // Restart sample time at a chosen sample, with a reset of the manager and of the engine model
  task automatic restart_time(sample_n_t start);
    rst_n <= 1'b0;
    @(negedge clk);
    sample_now = start;
    slot_cycle = 0;
    cap_start = start - SAMPLE_N_W'(4 * SPAN);
    cap_antenna = 0;
    frozen_valid = 1'b0;
    frozen_snapshots = 0;
    do_reset();
    clear_seen();
    answered = 0;
    $display("%s: sample time restarts at %h", name, sample_now);
  endtask

  // Wait until n reaches a sample
  task automatic wait_sample(sample_n_t at);
    while (sample_after(at, sample_now)) @(posedge clk);
  endtask

  // Lane port model from the booking table of Start scheduling
  localparam int PIPE_SAMPLES = (BUILD_NAME == "survey") ? 5 : 3;
  localparam int FETCH_SAMPLES = (BUILD_NAME == "survey") ? 23 : 13;
  localparam int MOVE_MAX_AHEAD = 256;
  localparam sample_n_t LAST_SAMPLE = '1;

  sample_n_t model_port;
  sample_n_t model_lane [NUM_LANES];

  function automatic void model_clear(sample_n_t now);
    model_port = now;
    foreach (model_lane[l]) model_lane[l] = now;
  endfunction

  // Give the apply sample of a command and whether it is accepted, and book it
  function automatic sample_n_t model_book(host_cmd_t cmd, sample_n_t taken, output bit accepted);
    sample_n_t earliest;
    sample_n_t start_at;
    sample_n_t apply;
    longint ahead;
    bit in_window;
    int lane;
    earliest = taken + SAMPLE_N_W'(PIPE_SAMPLES);
    start_at = sample_later(model_port, earliest);
    lane = int'(cmd.channel) / CHANNELS_PER_LANE;
    accepted = 1'b1;
    apply = '0;
    case (cmd.op)
      HOST_CMD_START: begin
        start_at = sample_later(model_lane[lane], start_at);
        apply = start_at + SAMPLE_N_W'(FETCH_SAMPLES);
        model_port = apply + 1'b1;
        model_lane[lane] = start_at + SAMPLE_N_W'(LOAD_SAMPLES);
      end
      HOST_CMD_STOP, HOST_CMD_RELEASE: begin
        apply = start_at + SAMPLE_N_W'(2);
        model_port = apply + 1'b1;
      end
      HOST_CMD_MOVE: begin
        apply = cmd.move_sample;
        ahead = sample_diff(cmd.move_sample, taken);
        in_window = (ahead >= MOVE_MIN_AHEAD) && (ahead < MOVE_MAX_AHEAD) && sample_after(cmd.move_sample, start_at);
        accepted = (NUM_ANTENNAS > 1) && in_window;
        if (in_window) model_port = apply + 1'b1;
      end
      default: ;
    endcase
    return apply;
  endfunction

  // Send a command once n has reached a sample, with its own samples taken from n, and give back n
  task automatic send_at(inout host_cmd_t cmd, input sample_n_t at, input int move_ahead, output sample_n_t taken);
    @(negedge clk);
    while (!host_cmds.ready || sample_after(at, sample_now)) @(negedge clk);
    taken = sample_now;
    if (cmd.op == HOST_CMD_START) cmd.ref_sample = taken;
    if (cmd.op == HOST_CMD_MOVE) cmd.move_sample = taken + SAMPLE_N_W'(move_ahead);
    host_cmds.valid = 1'b1;
    host_cmds.data  = cmd;
    @(posedge clk);
    host_cmds.valid <= 1'b0;
  endtask

  // Send one command at a sample and check it against the port model
  task automatic wrap_step(host_cmd_t cmd, sample_n_t at, int move_ahead, string what);
    sample_n_t taken;
    sample_n_t expected;
    bit accepted;
    int first_seen;
    int first_errors;
    first_seen   = lane_seen.size();
    first_errors = error_events;
    send_at(cmd, at, move_ahead, taken);
    expected = model_book(cmd, taken, accepted);
    wait_idle();
    if (!accepted) begin
      check(lane_seen.size() == first_seen && error_events == first_errors + 1, $sformatf(
            "%s at n = %h is not refused", what, taken));
      $display("%s: %s at n = %h refused", name, what, taken);
      return;
    end
    check(lane_seen.size() == first_seen + 1 && error_events == first_errors, $sformatf(
          "%s at n = %h gave %0d lane commands and %0d refusals",
          what,
          taken,
          lane_seen.size() - first_seen,
          error_events - first_errors
          ));
    if (lane_seen.size() == first_seen + 1) begin
      check(lane_seen[first_seen].apply == expected, $sformatf(
            "%s at n = %h applies at %h (lead %0d), expected %h",
            what,
            taken,
            lane_seen[first_seen].apply,
            sample_diff(
                lane_seen[first_seen].apply, taken
            ),
            expected
            ));
      $display("%s: %s at n = %h applies at %h", name, what, taken, lane_seen[first_seen].apply);
    end
  endtask

  function automatic host_cmd_t wrap_start(int channel);
    host_cmd_t cmd;
    cmd = random_start(channel);
    cmd.antenna = '0;
    cmd.loop_cfg.reacquire = 1'b0;
    cmd.loop_cfg.stream_mode = 1'b0;
    return cmd;
  endfunction

  // Send a command as soon as the port takes it, with its own samples taken from n, and give back n
  task automatic send_now(inout host_cmd_t cmd, input int move_ahead, output sample_n_t taken);
    send_at(cmd, sample_now, move_ahead, taken);
  endtask

  function automatic lane_cmd_e lane_op(host_cmd_e op);
    case (op)
      HOST_CMD_START: return CMD_START;
      HOST_CMD_MOVE: return CMD_MOVE;
      default: return CMD_STOP;
    endcase
  endfunction

  // Test: a one-cycle reset in mid-traffic that clears n, then commands booked from the new n
  task automatic test_reset_short();
    gen_t generation;
    host_cmd_t cmd[3];
    sample_n_t taken[3];
    sample_n_t expected[3];
    bit accepted[3];
    string what[3];
    int first_errors;
    int lane_count;
    engine_ready <= 1'b0;
    slot_clear_in_reset = 1'b1;
    $display("%s: traffic at n = %h", name, sample_now);
    host_start(4, 1'b0, generation, 0);
    host_start(9, 1'b0, generation, 0);
    cmd[0] = wrap_start(12);
    send_now(cmd[0], 0, taken[0]);
    cmd[1] = blank_cmd(HOST_CMD_STOP, 9);
    send_now(cmd[1], 0, taken[1]);
    wait_cycles(2);

    // Hold the reset for exactly one edge
    $display("%s: one-cycle reset at n = %h with commands in flight", name, sample_now);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    foreach (lane_reg_busy[c]) lane_reg_busy[c] = 1'b0;
    foreach (lane_last_load[l]) lane_last_load[l] = -1000;
    cap_start = sample_now - SAMPLE_N_W'(4 * SPAN);
    frozen_valid = 1'b0;
    frozen_snapshots = 0;
    clear_seen();
    check(sample_now == '0, $sformatf("n is %h after the reset, expected it cleared", sample_now));
    model_clear(sample_now);

    // Send a START, a STOP and a MOVE back to back
    cmd[0] = wrap_start(4);
    what[0] = "START of channel 4";
    cmd[1] = blank_cmd(HOST_CMD_STOP, 9);
    what[1] = "STOP of channel 9";
    cmd[2] = blank_cmd(HOST_CMD_MOVE, 4);
    what[2] = "MOVE of channel 4";
    first_errors = error_events;
    for (int k = 0; k < 3; k++) begin
      send_now(cmd[k], 128, taken[k]);
      expected[k] = model_book(cmd[k], taken[k], accepted[k]);
    end
    wait_idle();

    // Check each apply sample against the booking model
    lane_count = 0;
    for (int k = 0; k < 3; k++) begin
      int found;
      if (!accepted[k]) begin
        $display("%s: %s at n = %h refused", name, what[k], taken[k]);
        continue;
      end
      lane_count++;
      found = -1;
      foreach (lane_seen[j]) begin
        if (lane_seen[j].channel == int'(cmd[k].channel) && lane_seen[j].payload.op == lane_op(cmd[k].op)) found = j;
      end
      if (found < 0) begin
        check(1'b0, $sformatf("%s at n = %h reached no lane", what[k], taken[k]));
        continue;
      end
      check(lane_seen[found].apply == expected[k], $sformatf(
            "%s at n = %h applies at %h, expected %h", what[k], taken[k], lane_seen[found].apply, expected[k]));
      $display("%s: %s at n = %h applies at %h", name, what[k], taken[k], lane_seen[found].apply);
    end
    check(lane_seen.size() == lane_count, $sformatf("%0d lane commands, expected %0d", lane_seen.size(), lane_count));
    check(error_events == first_errors + (accepted[2] ? 0 : 1), $sformatf("%0d refusals", error_events - first_errors));
    check(late_starts == 0, $sformatf("%0d late commands", late_starts));
  endtask

  // Test: bookings, moves and stops on both sides of the wrap
  task automatic test_wrap_cmd();
    engine_ready <= 1'b0;
    check(sample_diff(LAST_SAMPLE - 999, sample_now) > 500, $sformatf(
          "sample time starts at %h, too close to the wrap or past it", sample_now));
    $display("%s: a MOVE and a STOP whose samples lie past the wrap", name);
    model_clear(sample_now);
    wrap_step(wrap_start(0), sample_now, 0, "START of channel 0");
    wrap_step(blank_cmd(HOST_CMD_MOVE, 0), LAST_SAMPLE - 99, 128, "MOVE of channel 0");
    wrap_step(blank_cmd(HOST_CMD_STOP, 1), LAST_SAMPLE - 6, 0, "STOP of channel 1");

    $display("%s: commands after the wrap behind bookings made before it", name);
    restart_time(start_n);
    model_clear(sample_now);
    wrap_step(wrap_start(0), sample_now, 0, "START of channel 0");
    wrap_step(blank_cmd(HOST_CMD_MOVE, 0), LAST_SAMPLE - 999, 128, "MOVE of channel 0");
    wrap_step(wrap_start(9), LAST_SAMPLE - 299, 0, "START of channel 9");
    wrap_step(wrap_start(1), 100, 0, "START of channel 1");
    wrap_step(wrap_start(10), 200, 0, "START of channel 10");
    wrap_step(blank_cmd(HOST_CMD_STOP, 1), 300, 0, "STOP of channel 1");
    check(late_starts == 0, $sformatf("%0d late commands", late_starts));
  endtask

  // The scenario of mgr_reacq_share with the window at a chosen n0, and with a retry of channel 0
  // whose failed result comes back after a newer window is frozen
  task automatic wrap_share(sample_n_t window_n0, bit retry);
    localparam longint AGE_LIMIT = longint'(1) << 24;
    gen_t generation[4];
    sample_n_t n0;
    int first_seen;
    int k;
    int starts;
    restart_time(LAST_SAMPLE - 19_999);
    reacq_cfg <= '{
        coarse_bins: 4'd1,
        noncoh_count: 3'd1,
        power_shift: 5'd2,
        retries: retry ? 4'd1 : 4'd0,
        t1: 16'h0300,
        t2: 16'h0180
    };
    engine_ready <= 1'b0;
    for (int c = 0; c < 4; c++) begin
      host_start(c, 1'b1, generation[c], 0);
      true_rate[c]   = $signed(32'($urandom_range(600_000))) - 32'sd300_000;
      answer_pass[c] = 1'b1;
      fails_left[c]  = 0;
    end
    clear_seen();
    first_seen = lane_seen.size();
    wait_sample(window_n0 + SAMPLE_N_W'(SPAN));
    freeze_with_host_job(n0);
    $display("%s: window n0 %h, losses before it and one after it", name, n0);
    true_epoch[0] = n0 - 5000;
    true_epoch[1] = n0 - SAMPLE_N_W'(AGE_LIMIT - 1000);
    true_epoch[2] = n0 - SAMPLE_N_W'(AGE_LIMIT + 1000);
    true_epoch[3] = n0 + 6000;
    if (retry) begin
      fails_left[0] = 1;
      hold_channel  = 0;
    end
    for (int c = 0; c < 4; c++) send_loss(c, generation[c], true_epoch[c], true_rate[c]);
    engine_ready <= 1'b1;
    answer_jobs(retry ? 6 : 5, 20_000_000);
    wait_idle();
    check(jobs_seen.size() == (retry ? 6 : 5), $sformatf("%0d searches, expected %0d", jobs_seen.size(), retry ? 6 : 5
          ));

    check_shared_window(n0);

    // The retry reuses the newer window at once
    if (retry) begin
      int failed;
      failed = job_of(0);
      k = job_of(0, 1);
      if (k < 0 || job_of(3) < 0) begin
        check(1'b0, "no retry of channel 0 and search of channel 3");
      end else begin
        $display("%s: channel 0 failed on the window at %h and retries on the window at %h", name, job_window[failed],
                 job_window[k]);
        check(!jobs_seen[k].new_snapshot && job_reused[k] && job_window[k] == job_window[job_of(3)] && sample_after(
              job_window[k], job_window[failed]), $sformatf(
              "channel 0 retry: new snapshot %0d, reused %0d, n0 %h, expected a reuse of %h",
              jobs_seen[k].new_snapshot,
              job_reused[k],
              job_window[k],
              job_window[job_of(
                  3
              )]
              ));
        check(narrow_around(jobs_seen[k], expected_centre(0, job_window[k])), $sformatf(
              "channel 0 retry: blocks %0d to %0d", jobs_seen[k].first_block, jobs_seen[k].last_block));
      end
    end

    // Every channel restarts once
    for (int c = 0; c < 4; c++) begin
      starts = 0;
      for (int j = first_seen; j < lane_seen.size(); j++) begin
        if (lane_seen[j].channel == c && lane_seen[j].payload.op == CMD_START) starts++;
      end
      check(starts == 1, $sformatf("channel %0d restarted %0d times", c, starts));
    end
    check(block_misses == 0, $sformatf("%0d searches missed the channel's code phase", block_misses));
    check(reuse_misses == 0, $sformatf("%0d reuse jobs found no frozen window", reuse_misses));
    check(status.reacq_pending == '0, $sformatf("bitmap %h left after the searches", status.reacq_pending));
    check(late_starts == 0, $sformatf("%0d late starts", late_starts));
  endtask

  // Test: shared windows and retries across the wrap
  task automatic test_wrap_reacq();
    $display("%s: window before the wrap, a loss after it and a retry on the next window", name);
    wrap_share(LAST_SAMPLE - 4999, 1'b1);
    $display("%s: window after the wrap, losses before it", name);
    wrap_share(SAMPLE_N_W'(3000), 1'b0);
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    name = test_name();
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("%s: build %s, seed %s (%0d)", name, BUILD_NAME, seed_name, seed);

    // Start sample time where the test asks, such as just before the counter's wrap
    if ($value$plusargs("start_n=%h", start_n)) begin
      sample_now = start_n;
      cap_start  = start_n - SAMPLE_N_W'(4 * SPAN);
    end
    $display("%s: sample time starts at %h", name, sample_now);
    host_cmds.valid = 1'b0;
    host_cmds.data = '0;
    host_jobs.valid = 1'b0;
    host_jobs.data = '0;
    loss_events.valid = 1'b0;
    loss_events.data = '0;
    acq_results.valid = 1'b0;
    acq_results.data = '0;
    notch.valid = 1'b0;
    notch.event_data = '0;
    notch.drop = 1'b0;
    handoff_cfg = '0;
    reacq_cfg = '{
        coarse_bins: 4'd3,
        noncoh_count: 3'd1,
        power_shift: 5'd2,
        retries: 4'd0,
        t1: 16'h0300,
        t2: 16'h0180
    };
    do_reset();
    clear_seen();
    case (name)
      "mgr_job_refuse": test_job_refuse();
      "mgr_handoff": test_handoff_exact();
      "mgr_result_handoff": test_handoff();
      "mgr_handoff_burst": test_handoff_burst();
      "mgr_reacq_all": begin
        model_waits = 1'b1;
        test_reacq_all();
      end
      "mgr_reacq_stop": test_reacq_stop();
      "mgr_reacq_capture": begin
        model_waits = 1'b1;
        test_reacq_capture();
      end
      "mgr_reacq_share": begin
        model_waits = 1'b1;
        test_reacq_share();
      end
      "mgr_reacq_retry": begin
        model_waits = 1'b1;
        test_reacq_retry();
      end
      "mgr_commands": test_commands();
      "mgr_move_window": test_move_window();
      "mgr_reset": test_reset();
      "mgr_reset_short": test_reset_short();
      "mgr_credit_full": test_credit_full();
      "mgr_notch_event": test_notch_event();
      "mgr_event_window": test_event_window();
      "mgr_wrap_cmd": test_wrap_cmd();
      "mgr_wrap_reacq": begin
        model_waits = 1'b1;
        test_wrap_reacq();
      end
      default: check(1'b0, $sformatf("unknown test '%s'", name));
    endcase
    if (name == "mgr_result_handoff") check(status.event_drop_count == '0, "no event dropped");
    $display("%s: %0d passed, %0d failed", name, passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
