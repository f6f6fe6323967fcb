// Acquisition control testbench

module tb_acq_ctl;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_acq_pkg::*;

  localparam int SNAPSHOT_SAMPLES = 600;
  localparam int RING_SAMPLES = ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES;
  localparam int RING_W = $clog2(RING_SAMPLES + 1);
  localparam int SAMPLE_SPACING = 4;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam real CODE_DOPPLER_PER_BIN = 62.5 * 4294967296.0 / (1540.0 * 4_092_000.0);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  string test_name;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("%s: watchdog expired at cycle %0d", test_name, cycle);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
    $fatal(1, "watchdog");
  end

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endfunction

  // Device and models
  kg_decim_if decim ();
  kg_acq_snap_if snap ();
  kg_stream_if #(.T(acq_job_t)) jobs ();
  kg_stream_if #(.T(acq_result_t)) results ();
  kg_stream_if #(.T(acq_pass_t)) issued ();
  kg_stream_if #(.T(acq_pass_t)) finished ();
  kg_stream_if #(.T(acq_peaks_t)) peaks ();

  acq_hint_t                                  hint;
  acq_cfg_t                                   cfg;
  acq_status_t                                status;
  logic                                       done_event;
  logic                                       capture_enable;
  logic        [ANTENNA_W-1:0]                capture_antenna;
  logic                                       freeze;
  logic        [          1:0]                read_hold;
  logic                                       capture_bank;
  logic                                       frozen_valid;
  logic        [          1:0][ANTENNA_W-1:0] bank_antenna;
  logic        [          1:0][   RING_W-1:0] bank_count;
  sample_n_t   [          1:0]                bank_last_n;
  logic        [          1:0]                buf_free;
  logic                                       accumulating;
  acq_banks_t                                 banks;

  kg_acq_snapshot #(
      .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
  ) u_snapshot (
      .clk         (clk),
      .rst_n       (rst_n),
      .decim       (decim.sink),
      .snap        (snap.store),
      .enable      (capture_enable),
      .antenna     (capture_antenna),
      .freeze      (freeze),
      .read_hold   (read_hold),
      .capture_bank(capture_bank),
      .frozen_valid(frozen_valid),
      .bank_antenna(bank_antenna),
      .bank_count  (bank_count),
      .bank_last_n (bank_last_n)
  );

  kg_acq_ctrl #(
      .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .jobs           (jobs.sink),
      .hint           (hint),
      .results        (results.source),
      .cfg            (cfg),
      .status         (status),
      .done_event     (done_event),
      .passes         (issued.source),
      .pass_done      (finished.valid && finished.ready),
      .pass_done_bank (finished.data.bank),
      .accumulating   (accumulating),
      .peaks          (peaks.sink),
      .capture_enable (capture_enable),
      .capture_antenna(capture_antenna),
      .freeze         (freeze),
      .read_hold      (read_hold),
      .capture_bank   (capture_bank),
      .frozen_valid   (frozen_valid),
      .bank_antenna   (bank_antenna),
      .bank_count     (bank_count),
      .bank_last_n    (bank_last_n),
      .banks          (banks)
  );

  tb_acq_array_model #(
      .SNAPSHOT_SAMPLES(SNAPSHOT_SAMPLES)
  ) u_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .passes      (issued.sink),
      .snap        (snap.array),
      .buf_free    (buf_free),
      .done        (finished.source),
      .accumulating(accumulating)
  );

  tb_acq_backend_model u_backend (
      .clk     (clk),
      .rst_n   (rst_n),
      .buf_free(buf_free),
      .passes  (finished.sink),
      .peaks   (peaks.source)
  );

  // Sample values follow from sample time and antenna
  function automatic decim_sample_t sample_value(sample_n_t n, int antenna);
    logic [31:0] mix;
    mix = 32'(n) * 32'h9E37_79B1 + 32'(antenna) * 32'h85EB_CA6B;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B_3C6D;
    return decim_sample_t'(mix[19:16]);
  endfunction

  // Decimated sample source
  bit        source_on = 1'b0;
  int        skip_samples = 0;
  sample_n_t next_n = 48'd1000;
  int        source_phase = 0;

  always @(posedge clk) begin
    source_phase <= (source_phase == SAMPLE_SPACING - 1) ? 0 : source_phase + 1;
    if (source_on && source_phase == 0) begin
      sample_n_t n;
      n = next_n + sample_n_t'(skip_samples * DECIMATION);
      skip_samples = 0;
      decim.valid    <= 1'b1;
      decim.sample_n <= n;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        decim.sample[antenna] <= sample_value(n, antenna);
      end
      next_n = n + sample_n_t'(DECIMATION);
    end else begin
      decim.valid <= 1'b0;
    end
  end

  // Capture model, one cycle behind so that a freeze is seen in its own cycle
  bit              model_prev_valid = 1'b0;
  sample_n_t       model_prev_n;
  logic      [1:0] model_prev_hold = '0;
  logic      [1:0] model_prev_frozen = '0;
  int              model_outstanding       [                       2] = '{0, 0};
  int              model_capture = 0;
  int              model_count = 0;
  sample_n_t       model_last_n;
  int              model_antenna = 0;
  sample_n_t       model_bank_last_n       [                       2];
  int              model_bank_antenna      [                       2];
  int              model_bank_count        [                       2];
  int              freeze_events = 0;
  longint          freeze_cycle = 0;
  int              freeze_count = 0;
  bit              freeze_held = 1'b0;
  longint          reach_cycle             [ACQ_SNAPSHOTS_PER_BANK+1];
  longint          freeze_reach            [ACQ_SNAPSHOTS_PER_BANK+1];

  function automatic void model_restart();
    model_count = 0;
    for (int count = 0; count <= ACQ_SNAPSHOTS_PER_BANK; count++) reach_cycle[count] = -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Freeze in the previous cycle
      if (status.bank_frozen != model_prev_frozen) begin
        model_bank_last_n[model_capture] = model_last_n;
        model_bank_antenna[model_capture] = model_antenna;
        model_bank_count[model_capture] = model_count;
        freeze_count = model_count;
        freeze_reach = reach_cycle;
        freeze_cycle = cycle - 1;
        freeze_events++;
        model_capture = 1 - model_capture;
        freeze_held   = model_outstanding[model_capture] != 0;
        model_restart();
      end

      // Sample of the previous cycle
      if (model_prev_valid && !model_prev_hold[model_capture]) begin
        if (model_count == 0 || model_prev_n != model_last_n + sample_n_t'(DECIMATION)) begin
          model_restart();
        end
        if (model_count < RING_SAMPLES) model_count++;
        model_last_n = model_prev_n;
        for (int count = 1; count <= ACQ_SNAPSHOTS_PER_BANK; count++) begin
          if (model_count == count * SNAPSHOT_SAMPLES && reach_cycle[count] < 0)
            reach_cycle[count] = cycle - 1;
        end
      end

      // This cycle
      model_prev_valid  = decim.valid && cfg.enable;
      model_prev_n      = decim.sample_n;
      model_prev_frozen = status.bank_frozen;
      for (int bank = 0; bank < 2; bank++) begin
        model_prev_hold[bank] = (model_outstanding[bank] != 0) || (issued.valid && issued.data.bank == 1'(bank));
      end
      if (issued.valid && issued.ready) model_outstanding[issued.data.bank]++;
      if (finished.valid && finished.ready) model_outstanding[finished.data.bank]--;
    end
  end

  // Switch the model's capture antenna between samples
  task automatic set_hint(int antenna);
    @(posedge clk iff decim.valid);
    @(negedge clk);
    hint.valid   = 1'b1;
    hint.antenna = ANTENNA_W'(antenna);
    @(negedge clk);
    if (antenna != model_antenna) begin
      model_antenna = antenna;
      model_restart();
    end
  endtask

  // Expected passes and results
  typedef struct {
    acq_job_t job;
    bit       expect_freeze;
    int       freeze_events_at_take;
    int       pass_count;
    int       last_coarse;
    int       last_block;
  } job_record_t;

  job_record_t pending_jobs               [$];
  acq_pass_t   expected_passes            [$];
  acq_result_t expected_results           [$];
  int          jobs_in_flight = 0;
  int          results_seen = 0;
  int          done_events = 0;
  int          passes_checked = 0;
  int          bank_reports = 0;

  // Counter model
  longint      model_accum = 0;
  longint      model_active = 0;
  longint      model_passes_done = 0;
  longint      model_jobs_done = 0;
  int          results_stall_percent = 30;

  function automatic int limit_noncoh(int value);
    if (value == 0) return 1;
    return (value > ACQ_SNAPSHOTS_PER_BANK) ? ACQ_SNAPSHOTS_PER_BANK : value;
  endfunction

  function automatic int limit_coarse(int value);
    if (value == 0) return 1;
    return (value > ACQ_MAX_COARSE_BINS) ? ACQ_MAX_COARSE_BINS : value;
  endfunction

  function automatic int limit_block(int value);
    return (value >= ACQ_BLOCKS) ? ACQ_BLOCKS - 1 : value;
  endfunction

  function automatic logic [CODE_RATE_W-1:0] expected_code_rate(int doppler);
    real rate;
    rate = CODE_DOPPLER_PER_BIN * doppler;
    return CODE_RATE_W'(longint'(1) << 30) + CODE_RATE_W'(longint'($floor(rate + 0.5)));
  endfunction

  // List the job's passes in search order
  function automatic void plan_passes(ref job_record_t record);
    int noncoh;
    int coarse;
    int block;
    int blocks;
    noncoh = limit_noncoh(record.job.noncoh_count);
    coarse = limit_coarse(record.job.coarse_bins);
    block = limit_block(record.job.first_block);
    blocks = (limit_block(record.job.last_block) - block + ACQ_BLOCKS) % ACQ_BLOCKS + 1;
    record.pass_count = 0;
    for (int tile_block = 0; tile_block < blocks; tile_block++) begin
      for (int index = 0; index < coarse; index++) begin
        for (
            int snapshot = ACQ_SNAPSHOTS_PER_BANK - noncoh;
            snapshot < ACQ_SNAPSHOTS_PER_BANK;
            snapshot++
        ) begin
          acq_pass_t pass;
          int bin;
          int doppler;
          bin                 = index - coarse / 2;
          doppler             = int'(record.job.centre_doppler) + 16 * bin;
          pass                = '0;
          pass.snapshot       = SNAP_IDX_W'(snapshot);
          pass.block          = ACQ_BLOCK_W'(block);
          pass.base_phase     = CODE_PHASE_W'(block * NUM_HYPOTHESES);
          pass.coarse_bin     = COARSE_W'(bin);
          pass.carr_rate      = CARR_RATE_W'(longint'(doppler) * 65_600);
          pass.code_rate      = expected_code_rate(doppler);
          pass.pilot_code     = record.job.pilot_code;
          pass.first_snapshot = (snapshot == ACQ_SNAPSHOTS_PER_BANK - noncoh);
          pass.last_snapshot  = (snapshot == ACQ_SNAPSHOTS_PER_BANK - 1);
          pass.first_tile     = (tile_block == 0) && (index == 0);
          pass.last_tile      = (tile_block == blocks - 1) && (index == coarse - 1);
          pass.power_shift    = record.job.power_shift;
          pass.t1             = record.job.t1;
          pass.t2             = record.job.t2;
          expected_passes.push_back(pass);
          record.pass_count++;
          record.last_coarse = bin;
          record.last_block  = block;
        end
      end
      block = (block + 1) % ACQ_BLOCKS;
    end
  endfunction

  // Window of a job's bank, newest sample last
  function automatic sample_n_t window_first_n(int bank, int snapshot);
    return model_bank_last_n[bank] - sample_n_t'((RING_SAMPLES - 1 - snapshot * SNAPSHOT_SAMPLES) * DECIMATION);
  endfunction


  // Check every issued pass
  acq_pass_t job_first_pass;
  int        job_bank = 0;

  always @(posedge clk) begin
    if (rst_n && issued.valid && issued.ready) begin
      acq_pass_t got;
      acq_pass_t want;
      got = issued.data;
      if (expected_passes.size() == 0) begin
        check(1'b0, "pass issued with none expected");
      end else begin
        want = expected_passes.pop_front();
        if (want.first_tile && want.first_snapshot) begin
          job_record_t record;
          int events;
          record = pending_jobs.pop_front();
          events = freeze_events - record.freeze_events_at_take;
          check(
              (events != 0) == record.expect_freeze, $sformatf(
              "job %0d: freeze seen %0d, expected %0d", record.job.tag, events, record.expect_freeze
              ));
          job_bank = 1 - model_capture;
          check(got.bank == 1'(job_bank), $sformatf(
                "job %0d: bank %0d, expected %0d", record.job.tag, got.bank, job_bank));
          expect_result(record, job_bank);
          check_bank_report(job_bank);
        end
        want.bank = 1'(job_bank);
        check(
            got.carr_rate == want.carr_rate && (got.code_rate - want.code_rate + 1) <= 2 &&
                  got.bank == want.bank && got.snapshot == want.snapshot && got.block == want.block &&
                  got.base_phase == want.base_phase && got.coarse_bin == want.coarse_bin &&
                  got.pilot_code == want.pilot_code && got.first_snapshot == want.first_snapshot &&
                  got.last_snapshot == want.last_snapshot && got.first_tile == want.first_tile &&
                  got.last_tile == want.last_tile && got.power_shift == want.power_shift &&
                  got.t1 == want.t1 && got.t2 == want.t2,
            $sformatf(
            "pass mismatch: got bank %0d snap %0d block %0d bin %0d rates %h %h, want bank %0d snap %0d block %0d bin %0d rates %h %h",
            got.bank,
            got.snapshot,
            got.block,
            got.coarse_bin,
            got.carr_rate,
            got.code_rate,
            want.bank,
            want.snapshot,
            want.block,
            want.coarse_bin,
            want.carr_rate,
            want.code_rate
            ));
      end
    end
  end

  // The frozen bank as reported to the channel manager
  function automatic void check_bank_report(int bank);
    int held;
    sample_n_t last_n0;
    held = model_bank_count[bank] / SNAPSHOT_SAMPLES;
    if (held > ACQ_SNAPSHOTS_PER_BANK) held = ACQ_SNAPSHOTS_PER_BANK;
    last_n0 = window_first_n(bank, ACQ_SNAPSHOTS_PER_BANK - 1) - sample_n_t'(3 * DECIMATION);
    bank_reports++;
    check(
        banks.frozen_valid && int'(banks.frozen_antenna) == model_bank_antenna[bank] &&
              int'(banks.frozen_snapshots) == held && banks.frozen_last_n0 == last_n0,
        $sformatf(
        "bank report: valid %0d antenna %0d snapshots %0d last n0 %0d, expected antenna %0d snapshots %0d last n0 %0d",
        banks.frozen_valid,
        banks.frozen_antenna,
        banks.frozen_snapshots,
        banks.frozen_last_n0,
        model_bank_antenna[bank],
        held,
        last_n0
        ));
  endfunction

  function automatic void expect_result(job_record_t record, int bank);
    acq_result_t result;
    int noncoh;
    int first;
    noncoh = limit_noncoh(record.job.noncoh_count);
    first = ACQ_SNAPSHOTS_PER_BANK - noncoh;
    result = '0;
    result.job = record.job;
    result.pass = record.pass_count[0];
    result.n0 = window_first_n(bank, first) - sample_n_t'(3 * DECIMATION);
    result.n0_frac = N0_FRAC_W'(128);
    result.antenna = ANTENNA_W'(model_bank_antenna[bank]);
    result.noise_mean = ACQ_POWER_W'(record.pass_count);
    for (int entry = 0; entry < ACQ_NUM_PEAKS; entry++) begin
      result.peaks[entry].power = ACQ_POWER_W'(1000 * (ACQ_NUM_PEAKS - entry) + record.pass_count);
      result.peaks[entry].code_phase = CODE_PHASE_W'(record.last_block * NUM_HYPOTHESES + 3 * entry);
      result.peaks[entry].doppler = doppler_t'(int'(record.job.centre_doppler) + 16 * record.last_coarse + entry - 8);
    end
    expected_results.push_back(result);
    check(model_bank_count[bank] >= noncoh * SNAPSHOT_SAMPLES, $sformatf(
          "job %0d: bank held %0d samples for %0d snapshots",
          record.job.tag,
          model_bank_count[bank],
          noncoh
          ));
  endfunction

  // Check the samples of every finished pass
  always @(posedge clk) begin
    while (u_array.finished_pass.size() != 0) begin
      acq_pass_t pass;
      sample_n_t first_n;
      int bad;
      pass = u_array.finished_pass.pop_front();
      first_n = window_first_n(pass.bank, pass.snapshot);
      bad = 0;
      for (int k = 0; k < SNAPSHOT_SAMPLES; k++) begin
        decim_sample_t got;
        got = u_array.finished_stream.pop_front();
        if (got !== sample_value(
                first_n + sample_n_t'(k * DECIMATION), model_bank_antenna[pass.bank]
            ))
          bad++;
      end
      passes_checked++;
      check(bad == 0, $sformatf(
            "pass bank %0d snapshot %0d: %0d of %0d samples differ from the window",
            pass.bank,
            pass.snapshot,
            bad,
            SNAPSHOT_SAMPLES
            ));
    end
  end

  // Take results with random stalls
  always @(posedge clk) begin
    if (rst_n && results.valid && results.ready) begin
      acq_result_t want;
      results_seen++;
      if (expected_results.size() == 0) begin
        check(1'b0, "result with none expected");
      end else begin
        want = expected_results.pop_front();
        check(results.data == want, $sformatf(
              "result tag %0d: n0 %0d ant %0d pass %0d peak0 %0d/%0d, expected n0 %0d ant %0d pass %0d peak0 %0d/%0d",
              results.data.job.tag,
              results.data.n0,
              results.data.antenna,
              results.data.pass,
              results.data.peaks[0].code_phase,
              results.data.peaks[0].doppler,
              want.n0,
              want.antenna,
              want.pass,
              want.peaks[0].code_phase,
              want.peaks[0].doppler
              ));
      end
    end
    results.ready <= ($urandom_range(99) >= results_stall_percent);
  end

  // Count what the counters should hold
  always @(posedge clk) begin
    if (!rst_n || cfg.counter_clear) begin
      model_accum = 0;
      model_active = 0;
      model_passes_done = 0;
      model_jobs_done = 0;
    end else begin
      if (accumulating) model_accum++;
      if (jobs_in_flight > 0) model_active++;
      if (finished.valid && finished.ready) model_passes_done++;
      if (peaks.valid && peaks.ready) model_jobs_done++;
    end
    if (rst_n) begin
      if (jobs.valid && jobs.ready) jobs_in_flight++;
      if (peaks.valid && peaks.ready) jobs_in_flight--;
      if (done_event) done_events++;
    end
  end

  // Push one job
  task automatic push_job(acq_job_t job, bit expect_freeze);
    job_record_t record;
    @(negedge clk);
    jobs.valid = 1'b1;
    jobs.data  = job;
    @(posedge clk iff jobs.ready);
    record.job = job;
    record.expect_freeze = expect_freeze;
    record.freeze_events_at_take = freeze_events;
    plan_passes(record);
    pending_jobs.push_back(record);
    @(negedge clk);
    jobs.valid = 1'b0;
    $display("%s: cycle %0d job %0d taken (antenna %0d, %0d snapshots, new %0d)", test_name, cycle,
             job.tag, job.antenna, limit_noncoh(job.noncoh_count), job.new_snapshot);
  endtask

  function automatic acq_job_t make_job(int tag, int antenna, int noncoh, bit new_snapshot);
    acq_job_t job;
    job = '0;
    job.tag = ACQ_TAG_W'(tag);
    job.antenna = ANTENNA_W'(antenna);
    job.pilot_code.w = PRIMARY_W_W'(100 + tag);
    job.pilot_code.p = PRIMARY_P_W'(2000 + tag);
    job.centre_doppler = doppler_t'(-37 + 5 * tag);
    job.coarse_bins = 4'd1;
    job.first_block = ACQ_BLOCK_W'(tag % ACQ_BLOCKS);
    job.last_block = ACQ_BLOCK_W'(tag % ACQ_BLOCKS);
    job.noncoh_count = 3'(noncoh);
    job.power_shift = 5'(tag % 32);
    job.t1 = ACQ_THRESHOLD_W'(16'h0300 + tag);
    job.t2 = ACQ_THRESHOLD_W'(16'h0180 + tag);
    job.new_snapshot = new_snapshot;
    return job;
  endfunction

  task automatic wait_results(int count);
    while (results_seen < count) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_freeze(int events);
    while (freeze_events < events) @(posedge clk);
  endtask

  // A waiting job must freeze as soon as its count is there
  task automatic check_freeze_time(string what, int noncoh, longint take_cycle);
    longint ready_cycle;
    ready_cycle = freeze_reach[noncoh];
    if (ready_cycle < 0) ready_cycle = take_cycle;
    if (take_cycle > ready_cycle) ready_cycle = take_cycle;
    check(freeze_cycle >= ready_cycle && freeze_cycle <= ready_cycle + 4, $sformatf(
          "%s: freeze at cycle %0d, capture ready at %0d", what, freeze_cycle, ready_cycle));
    check(freeze_count >= noncoh * SNAPSHOT_SAMPLES, $sformatf(
          "%s: froze with %0d samples", what, freeze_count));
    $display("%s: cycle %0d froze %0d samples (ready at %0d)", test_name, freeze_cycle,
             freeze_count, ready_cycle);
  endtask

  function automatic bit counters_match(string what);
    bit good;
    good = status.accum_cycles == 32'(model_accum) && status.active_cycles == 32'(model_active) &&
        status.passes_done == 32'(model_passes_done) && status.jobs_done == COUNT_W'(model_jobs_done);
    $display("%s: %s accum %0d/%0d active %0d/%0d passes %0d/%0d jobs %0d/%0d", test_name, what,
             status.accum_cycles, model_accum, status.active_cycles, model_active,
             status.passes_done, model_passes_done, status.jobs_done, model_jobs_done);
    return good;
  endfunction

  // Tests
  task automatic test_capture();
    acq_job_t job;
    longint   taken;

    // Follow the hint while capturing
    source_on = 1'b1;
    set_hint(0);
    repeat (SNAPSHOT_SAMPLES * SAMPLE_SPACING * 2) @(posedge clk);
    check(status.capture_antenna == '0, "capture antenna follows hint 0");
    check(status.bank_frozen == 2'b00, "no bank frozen before the first job");

    if (NUM_ANTENNAS > 1) begin
      set_hint(1);
      repeat (8) @(posedge clk);
      check(status.capture_antenna == 1'b1, "capture antenna follows hint 1");
      $display("%s: cycle %0d hint moved to antenna 1", test_name, cycle);
    end else begin
      set_hint(0);
      skip_samples = 5;
      repeat (3) @(posedge clk iff decim.valid);
      $display("%s: cycle %0d gap of five samples in sample time", test_name, cycle);
    end

    // Job on the hinted antenna waits for its two snapshots
    job = make_job(1, NUM_ANTENNAS - 1, 2, 1'b1);
    push_job(job, 1'b1);
    taken = cycle;
    wait_freeze(1);
    check_freeze_time("two-snapshot job after a switch", 2, taken);
    check(freeze_cycle > taken + SNAPSHOT_SAMPLES * SAMPLE_SPACING,
          "job waited for the new capture");
    check(status.bank_frozen == 2'b01, $sformatf("bank 0 frozen, got %b", status.bank_frozen));

    // New capture bank follows a later hint
    set_hint(0);
    repeat (8) @(posedge clk);
    check(status.capture_antenna == '0, "new capture bank follows hint 0");
    wait_results(1);

    // Gap in sample time after a full snapshot
    repeat ((SNAPSHOT_SAMPLES + 20) * SAMPLE_SPACING) @(posedge clk);
    skip_samples = 3;
    repeat (3) @(posedge clk iff decim.valid);
    $display("%s: cycle %0d gap of three samples in sample time", test_name, cycle);
    job = make_job(16, 0, 1, 1'b1);
    push_job(job, 1'b1);
    taken = cycle;
    wait_freeze(2);
    check_freeze_time("one-snapshot job after a gap", 1, taken);
    check(freeze_cycle > taken + (SNAPSHOT_SAMPLES - 10) * SAMPLE_SPACING,
          "job waited after the gap");
    wait_results(2);

    // Job on an antenna other than the hint takes the capture over
    if (NUM_ANTENNAS > 1) begin
      repeat (SNAPSHOT_SAMPLES * SAMPLE_SPACING) @(posedge clk);
      job = make_job(2, 1, 1, 1'b1);
      @(posedge clk iff decim.valid);
      push_job(job, 1'b1);
      taken = cycle;
      model_antenna = 1;
      model_restart();
      wait_freeze(3);
      check_freeze_time("job on the other antenna", 1, taken);
      wait_results(3);
    end
  endtask

  task automatic test_freeze();
    acq_job_t job;
    longint   taken;
    int       results_expected;

    source_on = 1'b1;
    set_hint(0);

    // Four-snapshot job after a capture of over two rings
    repeat (RING_SAMPLES * SAMPLE_SPACING * 2 + 1234) @(posedge clk);
    job = make_job(3, 0, 4, 1'b1);
    push_job(job, 1'b1);
    taken = cycle;
    wait_freeze(1);
    check_freeze_time("four-snapshot job after a long capture", 4, taken);

    // Short new-snapshot job right behind it waits for its own capture
    job = make_job(4, 0, 1, 1'b1);
    push_job(job, 1'b1);
    taken = cycle;
    wait_freeze(2);
    check_freeze_time("short job behind a long one", 1, taken);
    check(freeze_cycle > taken, "short job waited for a new capture");
    check(status.bank_frozen == 2'b10, $sformatf("bank 1 frozen, got %b", status.bank_frozen));
    wait_results(2);

    // Reuse of the frozen bank
    job = make_job(5, 0, 1, 1'b0);
    push_job(job, 1'b0);
    wait_results(3);
    check(freeze_events == 2, "reuse job froze no bank");
    results_expected = 3;

    // New snapshot while the array still reads the frozen bank
    wait_results(results_expected);
    repeat (SNAPSHOT_SAMPLES * SAMPLE_SPACING + 100) @(posedge clk);
    job = make_job(14, 0, 1, 1'b0);
    job.coarse_bins = 4'd3;
    job.first_block = ACQ_BLOCK_W'(0);
    job.last_block = ACQ_BLOCK_W'(1);
    push_job(job, 1'b0);
    job = make_job(15, 0, 1, 1'b1);
    push_job(job, 1'b1);
    taken = cycle;
    wait_freeze(3);
    check_freeze_time("new snapshot during reads", 1, taken);
    check(freeze_held, "capture into the searched bank held until its passes end");
    results_expected = 5;

    // Reuse on another antenna
    if (NUM_ANTENNAS > 1) begin
      job = make_job(7, 1, 1, 1'b0);
      @(posedge clk iff decim.valid);
      push_job(job, 1'b1);
      taken = cycle;
      model_antenna = 1;
      model_restart();
      wait_freeze(4);
      check(freeze_count >= SNAPSHOT_SAMPLES, $sformatf(
            "reuse job on antenna 1 froze %0d samples", freeze_count));
      results_expected = 6;
    end
    wait_results(results_expected);
  endtask

  task automatic test_order();
    acq_job_t job;

    source_on = 1'b1;
    set_hint(0);
    repeat (RING_SAMPLES * SAMPLE_SPACING + 100) @(posedge clk);

    // Block range that wraps
    job = make_job(8, 0, 2, 1'b1);
    job.first_block = ACQ_BLOCK_W'(ACQ_BLOCKS - 2);
    job.last_block = ACQ_BLOCK_W'(1);
    job.coarse_bins = 4'd3;
    job.centre_doppler = doppler_t'(-150);
    push_job(job, 1'b1);

    // Counts of zero mean one
    job = make_job(9, 0, 0, 1'b0);
    job.coarse_bins = 4'd0;
    job.first_block = ACQ_BLOCK_W'(5);
    job.last_block = ACQ_BLOCK_W'(5);
    job.centre_doppler = doppler_t'(400);
    push_job(job, 1'b0);

    // All eleven coarse bins, counts and block over the limits
    job = make_job(10, 0, 7, 1'b0);
    job.coarse_bins = 4'd15;
    job.first_block = '1;
    job.last_block = ACQ_BLOCK_W'(ACQ_BLOCKS - 1);
    job.centre_doppler = doppler_t'(-1234);
    push_job(job, 1'b0);

    // Even bin count
    job = make_job(11, 0, 1, 1'b0);
    job.coarse_bins = 4'd4;
    job.first_block = ACQ_BLOCK_W'(3);
    job.last_block = ACQ_BLOCK_W'(4);
    job.centre_doppler = doppler_t'(2000);
    push_job(job, 1'b0);

    wait_results(4);
    check(expected_passes.size() == 0, $sformatf("%0d passes never issued", expected_passes.size()
          ));
  endtask

  task automatic test_counters();
    acq_job_t job;

    source_on = 1'b1;
    set_hint(0);
    repeat (RING_SAMPLES * SAMPLE_SPACING + 100) @(posedge clk);
    check(counters_match("idle"), "counters idle");

    job = make_job(12, 0, 2, 1'b1);
    job.coarse_bins = 4'd2;
    push_job(job, 1'b1);
    repeat (SNAPSHOT_SAMPLES * 3) @(posedge clk);
    check(status.busy && status.job_active, "busy and job active during a job");
    check(counters_match("mid job"), "counters mid job");

    // Clear in the middle of a job
    @(negedge clk);
    cfg.counter_clear = 1'b1;
    @(negedge clk);
    cfg.counter_clear = 1'b0;
    job = make_job(13, 0, 1, 1'b0);
    job.coarse_bins = 4'd3;
    push_job(job, 1'b0);
    wait_results(2);
    check(!status.busy && !status.job_active, "idle after the jobs");
    check(counters_match("after clear"), "counters after clear");
    check(done_events == results_seen, $sformatf(
          "%0d done events for %0d results", done_events, results_seen));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "acq_ctl_freeze";
    $display("%s: build %s, snapshot %0d samples", test_name, BUILD_NAME, SNAPSHOT_SAMPLES);

    hint = '0;
    cfg = '0;
    jobs.valid = 1'b0;
    jobs.data = '0;
    results.ready = 1'b0;
    decim.valid = 1'b0;
    decim.sample = '0;
    decim.sample_n = '0;
    model_restart();

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cfg.enable = 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "acq_ctl_capture": test_capture();
      "acq_ctl_freeze": test_freeze();
      "acq_ctl_order": test_order();
      "acq_ctl_counters": test_counters();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    check(u_array.stream_errors == 0, $sformatf(
          "%0d gaps in snapshot streams", u_array.stream_errors));
    check(expected_results.size() == 0, $sformatf("%0d results missing", expected_results.size()));
    check(bank_reports > 0, "no bank report checked");
    $display("%s: %0d passes read and checked, %0d bank reports checked", test_name,
             passes_checked, bank_reports);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
