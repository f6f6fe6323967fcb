// Acquisition engine testbench

// Testbench models keep state in blocking assignments, mix widths in checks and use part of wide records
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */

module tb_acq;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;

  localparam int MAX_SAMPLES = 200_000;
  localparam int MAX_JOBS = 4;
  localparam int SETTLE_CYCLES = 20_000;
  localparam int CYCLES_PER_DECIM = CYCLES_PER_SAMPLE * DECIMATION;
  localparam int PASS_BUDGET = 60_000;
  localparam real BUSY_TARGET = 0.90;
  localparam real RATIO_LOW = 0.6;
  localparam real RATIO_HIGH = 1.6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string test_name;
  string seed_name;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  // Design under test with the real Legendre stores
  kg_decim_if decim ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) lane_rd ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) acq_rd ();
  kg_sec_rd_if sec_rd ();
  kg_stream_if #(.T(acq_job_t)) jobs ();
  kg_stream_if #(.T(acq_result_t)) results ();
  acq_hint_t hint;
  acq_cfg_t cfg;
  acq_status_t status;
  logic done_event;
  acq_banks_t banks;
  logic codegen_ready;

  kg_codegen #(
      .NUM_CLIENTS(1)
  ) u_codegen (
      .clk   (clk),
      .rst_n (rst_n),
      .code_rd(lane_rd.server),
      .acq_rd(acq_rd.server),
      .sec_rd(sec_rd.server),
      .ready (codegen_ready)
  );

  kg_acq_engine dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .decim     (decim.sink),
      .code_rd   (acq_rd.client),
      .jobs      (jobs.sink),
      .hint      (hint),
      .results   (results.source),
      .cfg       (cfg),
      .status    (status),
      .done_event(done_event),
      .banks     (banks)
  );

  assign lane_rd.req = '0;
  assign lane_rd.store = '{default: STORE_PRIMARY};
  assign lane_rd.addr = '0;
  assign sec_rd.en = 1'b0;
  assign sec_rd.addr = '0;

  function automatic void check(bit ok, string what);
    checks++;
    // Print rather than use $error, which ends a Verilator run before the closing count
    if (!ok) begin
      errors++;
      $display("ERROR: [%0d] %s: %s", cycle, test_name, what);
    end
  endfunction

  // Plan written by the model
  int sample_count;
  int antenna1_shift;
  int job_count;
  int job_field[MAX_JOBS][20];
  int expect_field[MAX_JOBS][9];
  logic [3:0] samples[MAX_SAMPLES];
  sample_n_t sample_n_of[MAX_SAMPLES];

  function automatic string build_folder();
    case (BUILD_ID)
      0: return "survey";
      1: return "lite";
      default: return "pnr";
    endcase
  endfunction

  // Split a plan line into its keyword and integers
  function automatic void split_line(string line, output string kind, output int values[$]);
    string word = "";
    values.delete();
    kind = "";
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n") begin
        if (word.len() != 0) begin
          if (kind == "") kind = word;
          else if (word[0] == "-") values.push_back(-word.substr(1, word.len() - 1).atoi());
          else values.push_back(word.atoi());
        end
        word = "";
      end else begin
        word = {word, line.substr(i, i)};
      end
    end
  endfunction

  task automatic read_plan();
    string folder;
    string root;
    string line;
    string kind;
    int values[$];
    int file;
    if (!$value$plusargs("acq_model=%s", folder)) begin
      if (!$value$plusargs("acq_model_root=%s", root)) root = "build/make/acq";
      folder = $sformatf("%s/%s.%s/%s", root, build_folder(), seed_name, test_name);
    end
    file = $fopen({folder, "/plan.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no model plan in %s (run the model rule first)", test_name, folder);

    // Read the sample count, the jobs and their expected results
    job_count = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      split_line(line, kind, values);
      if (kind == "samples" && values.size() == 2) begin
        sample_count   = values[0];
        antenna1_shift = values[1];
      end else if (kind == "job" && values.size() == 20) begin
        foreach (values[i]) job_field[values[0]][i] = values[i];
        job_count++;
      end else if (kind == "expect" && values.size() == 9) begin
        foreach (values[i]) expect_field[values[0]][i] = values[i];
      end else if (kind != "") begin
        $fatal(1, "%s: unreadable plan line: %s", test_name, line);
      end
    end
    $fclose(file);
    if (sample_count > MAX_SAMPLES || job_count == 0) $fatal(1, "%s: bad plan in %s", test_name, folder);
    $readmemh({folder, "/samples.hex"}, samples, 0, sample_count - 1);
    $display("%s: plan from %s, %0d samples, %0d jobs", test_name, folder, sample_count, job_count);
  endtask

  function automatic acq_job_t job_of(int index);
    acq_job_t job;
    job = '0;
    job.tag = job_field[index][1];
    job.antenna = '0;
    job.pilot_code.w = job_field[index][2];
    job.pilot_code.p = job_field[index][3];
    job.data_code.w = job_field[index][4];
    job.data_code.p = job_field[index][5];
    job.sec_code.w = job_field[index][6];
    job.sec_code.p = job_field[index][7];
    job.centre_doppler = job_field[index][8];
    job.coarse_bins = job_field[index][9];
    job.first_block = job_field[index][10];
    job.last_block = job_field[index][11];
    job.noncoh_count = job_field[index][12];
    job.power_shift = job_field[index][13];
    job.t1 = job_field[index][14];
    job.t2 = job_field[index][15];
    job.new_snapshot = job_field[index][16];
    job.channel = index;
    job.gen = index + 1;
    return job;
  endfunction

  function automatic int push_after(int index);
    return job_field[index][17];
  endfunction

  function automatic int window_of(int index);
    return job_field[index][18];
  endfunction

  function automatic int passes_of(int index);
    return job_field[index][19];
  endfunction

  // Stop a hung run
  longint watchdog_cycles = 0;

  initial begin
    wait (watchdog_cycles > 0);
    while (cycle < watchdog_cycles) @(posedge clk);
    $display("%s: %0d passed, %0d failed", test_name, checks, errors + 1);
    $fatal(1, "%s: watchdog after %0d cycles", test_name, watchdog_cycles);
  end

  // Decimated sample source
  sample_n_t now_sample;
  int slot_phase = 0;
  bit streaming = 1'b0;
  int next_sample = 0;

  always @(posedge clk) begin
    decim.valid <= 1'b0;
    if (slot_phase == CYCLES_PER_SAMPLE - 1) begin
      slot_phase = 0;
      now_sample = now_sample + 1'b1;
      if (now_sample % DECIMATION == DECIMATION - 1 && streaming && next_sample < sample_count) begin
        decim.valid <= 1'b1;
        decim.sample_n <= now_sample;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          decim.sample[a] <= samples[(next_sample+a*antenna1_shift)%sample_count];
        end
        sample_n_of[next_sample] = now_sample;
        next_sample++;
        if (next_sample % 20_460 == 0) $display("%s: [%0d] %0d samples delivered", test_name, cycle, next_sample);
      end
    end else begin
      slot_phase++;
    end
  end

  // Job and result bookkeeping
  int accepted = 0;
  int received = 0;
  acq_result_t result_data[$];
  longint active_tb = 0;
  longint busy_tb = 0;
  longint job_active_tb = 0;
  int done_events = 0;
  bit ready_random;
  bit result_waiting = 1'b0;
  acq_result_t result_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_waiting = 1'b0;
    end else begin
      if (accepted > received) active_tb++;
      if (status.busy) busy_tb++;
      if (status.job_active) job_active_tb++;
      if (done_event) done_events++;

      // Check the result handshake
      if (result_waiting) begin
        check(results.valid, "result valid dropped before ready");
        check(results.data == result_held, "result changed while waiting for ready");
      end
      result_waiting = results.valid && !results.ready;
      result_held = results.data;

      if (jobs.valid && jobs.ready) begin
        $display("%s: [%0d] job %0d accepted", test_name, cycle, accepted);
        accepted++;
      end
      if (results.valid && results.ready) begin
        result_data.push_back(results.data);
        $display("%s: [%0d] result of tag %0d, pass %0d", test_name, cycle, results.data.job.tag, results.data.pass);
        received++;
      end
    end
    results.ready <= ready_random ? ($urandom_range(3) != 0) : 1'b1;
  end

  // Report the engine's state now and then
  always @(posedge clk) begin
    if (cycle % 1_000_000 == 0 && cycle != 0) begin
      $display("%s: [%0d] job_active %0d, busy %0d, bank_frozen %b, job valid %0d ready %0d, %0d accepted, %0d results",
               test_name, cycle, status.job_active, status.busy, status.bank_frozen, jobs.valid, jobs.ready, accepted,
               received);
    end
  end

  // Job source, clocked so that the handshake is sampled like the design samples it
  int job_queue[$];

  always @(posedge clk) begin
    if (rst_n && jobs.valid && jobs.ready) void'(job_queue.pop_front());
    jobs.valid <= job_queue.size() != 0;
    jobs.data  <= job_queue.size() != 0 ? job_of(job_queue[0]) : '0;
  end

  task automatic push_job(int index);
    while (next_sample < push_after(index)) @(posedge clk);
    job_queue.push_back(index);
    while (job_queue.size() != 0) @(posedge clk);
  endtask

  task automatic wait_results(int count);
    while (received < count) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  function automatic int circular_distance(int a, int b);
    int d = (a - b) % CODE_PHASES;
    if (d < 0) d += CODE_PHASES;
    return d < CODE_PHASES - d ? d : CODE_PHASES - d;
  endfunction

  // Compare one result with the model and the generator's truth
  task automatic check_result(int index, acq_result_t result);
    int window = window_of(index);
    int predicted = expect_field[index][1];
    int model_phase = expect_field[index][2];
    int model_doppler = expect_field[index][3];
    real model_ratio = real'(expect_field[index][4]) / 1000.0;
    real truth_phase = real'(expect_field[index][5]) / 1000.0;
    real truth_doppler = real'(expect_field[index][6]) / 1000.0;
    bit has_truth = expect_field[index][7] != 0;
    bit exact = expect_field[index][8] != 0;
    int truth_cell = int'($floor(truth_phase));
    sample_n_t n_first = sample_n_of[window];
    acq_peak_t peak = result.peaks[0];
    int doppler = int'(peak.doppler);
    real ratio;
    string label = $sformatf("job %0d", index);

    $display("%s: %s result: pass %0d, phase %0d, doppler %0d, power %0d, mean %0d", test_name, label, result.pass,
             peak.code_phase, doppler, peak.power, result.noise_mean);
    $display("%s: %s model: pass %0d, phase %0d, doppler %0d, peak over mean %.1f", test_name, label, predicted,
             model_phase, model_doppler, model_ratio);
    check(result.job == job_of(index), {label, " job fields copied"});
    check(result.antenna == '0, {label, " antenna"});
    check(result.n0 == n_first - 3 * DECIMATION, $sformatf(
          "%s n0 %0d, expected %0d", label, result.n0, n_first - 3 * DECIMATION));
    check(result.n0_frac == 8'd128, $sformatf("%s n0_frac %0d, expected 128", label, result.n0_frac));
    check(result.pass == predicted[0], $sformatf("%s pass %0d, model %0d", label, result.pass, predicted));

    for (int i = 1; i < ACQ_NUM_PEAKS; i++) begin
      check(result.peaks[i].power <= result.peaks[i-1].power, $sformatf(
            "%s peak %0d stronger than peak %0d", label, i, i - 1));
    end

    check(result.noise_mean != 0, {label, " noise mean is zero"});
    if (result.noise_mean != 0) begin
      ratio = real'(peak.power) / real'(result.noise_mean);
      check(ratio >= RATIO_LOW * model_ratio && ratio <= RATIO_HIGH * model_ratio, $sformatf(
            "%s peak over mean %.1f, model %.1f", label, ratio, model_ratio));
    end

    if (has_truth && predicted != 0) begin
      check(circular_distance(peak.code_phase, model_phase) <= 1, $sformatf(
            "%s code phase %0d, model %0d", label, peak.code_phase, model_phase));
      check(circular_distance(peak.code_phase, truth_cell) <= 1, $sformatf(
            "%s code phase %0d, truth %.2f", label, peak.code_phase, truth_phase));
      if (exact) begin
        check(peak.code_phase == truth_cell, $sformatf(
              "%s code phase %0d, exactly %0d expected", label, peak.code_phase, truth_cell));
      end
      check(doppler - model_doppler <= 1 && model_doppler - doppler <= 1, $sformatf(
            "%s doppler %0d, model %0d", label, doppler, model_doppler));
      check(real'(doppler) - truth_doppler <= 1.0 && truth_doppler - real'(doppler) <= 1.0, $sformatf(
            "%s doppler %0d, truth %.2f", label, doppler, truth_doppler));
    end
  endtask

  // Counters against the testbench's own count
  task automatic check_counters(int first_job, int last_job);
    longint passes = 0;
    for (int j = first_job; j <= last_job; j++) passes += passes_of(j);
    $display("%s: counters accum %0d, active %0d, passes %0d, jobs %0d; testbench active %0d, busy %0d", test_name,
             status.accum_cycles, status.active_cycles, status.passes_done, status.jobs_done, active_tb, busy_tb);
    check(status.passes_done == passes, $sformatf("passes_done %0d, expected %0d", status.passes_done, passes));
    check(status.jobs_done == last_job - first_job + 1, $sformatf(
          "jobs_done %0d, expected %0d", status.jobs_done, last_job - first_job + 1));
    check(status.accum_cycles == passes * ACQ_SNAPSHOT_SAMPLES, $sformatf(
          "accum_cycles %0d, expected %0d", status.accum_cycles, passes * ACQ_SNAPSHOT_SAMPLES));
    check(
        status.active_cycles + 2 * (last_job - first_job + 1) >= active_tb &&
          status.active_cycles <= active_tb + 2 * (last_job - first_job + 1),
        $sformatf("active_cycles %0d, testbench %0d", status.active_cycles, active_tb));
    check(done_events == received, $sformatf("%0d done events for %0d results", done_events, received));
    check(!status.busy && !status.job_active, "engine idle after the last result");
  endtask

  task automatic reset_engine(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic start_stream(int first);
    next_sample = first;
    repeat (SETTLE_CYCLES) @(posedge clk);
    streaming = 1'b1;
  endtask

  // Plain flow: jobs in order, each pushed once its samples are due
  task automatic run_jobs();
    fork
      start_stream(0);
      for (int j = 0; j < job_count; j++) push_job(j);
    join
    wait_results(job_count);
    check(received == job_count, $sformatf("%0d results for %0d jobs", received, job_count));
    for (int j = 0; j < job_count && j < received; j++) check_result(j, result_data[j]);
  endtask

  task automatic test_busy_counters();
    run_jobs();
    check_counters(0, job_count - 1);
    check(job_active_tb + 2 >= status.active_cycles && job_active_tb <= status.active_cycles + 2, $sformatf(
          "job_active high %0d cycles, active_cycles %0d", job_active_tb, status.active_cycles));
    check(busy_tb >= status.accum_cycles, $sformatf(
          "busy %0d cycles, fewer than accum_cycles %0d", busy_tb, status.accum_cycles));

    // Clear the counters
    @(posedge clk);
    cfg.counter_clear <= 1'b1;
    @(posedge clk);
    cfg.counter_clear <= 1'b0;
    repeat (4) @(posedge clk);
    check(status.accum_cycles == 0 && status.active_cycles == 0 && status.passes_done == 0 && status.jobs_done == 0,
          "counters after counter_clear");

    // Hold idle and see the counters stay
    repeat (2000) @(posedge clk);
    check(status.accum_cycles == 0 && status.active_cycles == 0, "counters moved while idle");
  endtask

  task automatic test_reset_mid_job();
    longint busy_seen;
    fork
      start_stream(0);
      push_job(0);
    join
    while (!status.busy) @(negedge clk);
    busy_seen = cycle;
    repeat (5000) @(posedge clk);
    $display("%s: [%0d] reset in mid-job, %0d cycles into the first pass", test_name, cycle, cycle - busy_seen);
    streaming = 1'b0;
    reset_engine(16);
    accepted = 0;
    received = 0;
    result_data.delete();
    active_tb = 0;
    busy_tb = 0;
    job_active_tb = 0;
    done_events = 0;

    // Hold the next job valid from the first cycle after reset
    job_queue.push_back(1);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    check(!status.busy, "busy in the first cycle after reset");
    check(status.accum_cycles == 0 && status.passes_done == 0 && status.jobs_done == 0, "counters after reset");
    while (job_queue.size() != 0) @(posedge clk);

    // Restart the samples where the second job's window begins
    repeat (SETTLE_CYCLES) @(posedge clk);
    next_sample = window_of(1);
    streaming   = 1'b1;
    wait_results(1);
    repeat (PASS_BUDGET) @(posedge clk);
    check(received == 1, $sformatf("%0d results after reset, expected one", received));
    if (received > 0) begin
      check(result_data[0].job.tag == job_of(1).tag, "result after reset is of the job pushed after reset");
      check_result(1, result_data[0]);
    end
    check_counters(1, 1);
  endtask

  task automatic test_busy_target();
    real busy;
    real pass_cycles;
    longint full_search;
    run_jobs();
    check_counters(0, job_count - 1);
    busy = real'(status.accum_cycles) / real'(status.active_cycles);
    pass_cycles = real'(status.active_cycles) / real'(status.passes_done);
    full_search = longint'(pass_cycles * ACQ_BLOCKS * ACQ_MAX_COARSE_BINS);
    $display("%s: array busy %.2f%% over %0d passes, %.0f cycles per pass, full one-PRN search %0d cycles (%0d passes)",
             test_name, 100.0 * busy, status.passes_done, pass_cycles, full_search, ACQ_BLOCKS * ACQ_MAX_COARSE_BINS);
    check(busy >= BUSY_TARGET, $sformatf("array busy %.2f%% under the %.0f%% target", 100.0 * busy, 100.0 * BUSY_TARGET
          ));
  endtask

  initial begin
    longint budget;
    if (!$value$plusargs("test=%s", test_name)) test_name = "acq_present_absent";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    ready_random = $test$plusargs("ready_random") || test_name == "acq_busy_counters";
    $display("%s: build %s, %0d hypotheses, %0d blocks, seed %s", test_name, BUILD_NAME, NUM_HYPOTHESES, ACQ_BLOCKS,
             seed_name);

    // Idle inputs
    hint.valid = 1'b1;
    hint.antenna = '0;
    cfg.enable = 1'b1;
    cfg.counter_clear = 1'b0;
    decim.valid = 1'b0;
    decim.sample = '0;
    decim.sample_n = '0;
    now_sample = sample_n_t'(1000 * DECIMATION - 1);
    streaming = 1'b0;
    next_sample = 0;

    read_plan();
    budget = 4 * SETTLE_CYCLES + longint'(sample_count) * CYCLES_PER_DECIM;
    for (int j = 0; j < job_count; j++) budget += longint'(passes_of(j)) * PASS_BUDGET;
    watchdog_cycles = budget + budget / 2;
    $display("%s: watchdog at %0d cycles", test_name, watchdog_cycles);

    // Reset
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "acq_busy_counters": test_busy_counters();
      "acq_reset_mid_job": test_reset_mid_job();
      "acq_busy_target": test_busy_target();
      "acq_present_absent", "acq_sign_flip", "acq_coarse_edge", "acq_coarse_alias", "acq_wipe_image",
          "acq_bin_480hz", "acq_fine_30hz", "acq_short_follow", "acq_four_after_long", "acq_phase_edges",
          "acq_code_doppler", "acq_epoch_early": begin
        run_jobs();
        check_counters(0, job_count - 1);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("%s: finished after %0d cycles", test_name, cycle);
    $display("%s: %0d passed, %0d failed", test_name, checks, errors);
    if (errors != 0) $fatal(1, "%s: failed", test_name);
    $finish;
  end

endmodule
