// Search array testbench

module tb_acq_array;
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
  import tb_acq_array_pkg::*;

  localparam int WATCHDOG = 600_000;
  localparam int H = NUM_HYPOTHESES;
  localparam int PARTIALS = MODEL_MS * H;
  localparam int NOMINAL_RATE = 32'h4000_0000;
  localparam int FINE_RATE = 65_600;
  localparam int PASS_OVERHEAD_LIMIT = H + 64;

  // Expect the first write four cycles plus the tree depth after the closing sample
  function automatic int tree_levels();
    int levels;
    int span;
    levels = 1;
    span   = 4;
    while (span * 16 < H) begin
      levels++;
      span = span * 4;
    end
    return levels;
  endfunction

  localparam int READOUT_LATENCY = tree_levels() + 4;

  string test_name;
  logic clk;
  logic rst_n;
  int cycle;
  int checks_passed;
  int checks_failed;

  // Design and code generator
  kg_stream_if #(.T(acq_pass_t)) passes ();
  kg_stream_if #(.T(acq_pass_t)) done ();
  kg_code_rd_if #(.NUM_CLIENTS(NUM_LANES)) lane_rd ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) acq_rd ();
  kg_sec_rd_if sec_rd ();
  kg_acq_snap_if snap ();
  kg_acq_psum_if psum ();
  logic [PSUM_BUFFERS-1:0] buf_free;
  logic accumulating;
  logic code_ready;

  // Testbench processes keep their own state with blocking assignments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  kg_acq_array u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .passes      (passes),
      .code_rd     (acq_rd),
      .snap        (snap),
      .psum        (psum),
      .buf_free    (buf_free),
      .done        (done),
      .accumulating(accumulating)
  );

  kg_codegen #(
      .NUM_CLIENTS(NUM_LANES)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(lane_rd),
      .acq_rd (acq_rd),
      .sec_rd (sec_rd),
      .ready  (code_ready)
  );

  assign sec_rd.en   = 1'b0;
  assign sec_rd.addr = '0;

  function automatic void fail(string message);
    checks_failed++;
    $error("%s: cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void pass_check(string message);
    checks_passed++;
    $display("%s: cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
  end

  // Lane clients that keep the read port busy
  bit hog_enable;

  always @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!rst_n) begin
        lane_rd.req[lane] <= 1'b0;
      end else if (!lane_rd.req[lane] || lane_rd.gnt[lane]) begin
        lane_rd.req[lane]   <= hog_enable && ($urandom % 8 != 0);
        lane_rd.store[lane] <= STORE_PRIMARY;
        lane_rd.addr[lane]  <= CODE_ADDR_W'($urandom % PRIMARY_WORDS);
      end
    end
  end

  // Snapshot store with a random start latency
  int salt;
  int store_wait;
  int store_left;
  int store_k;
  int store_bank;
  int store_snapshot;
  int store_starts;
  int first_sample_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      snap.valid <= 1'b0;
      store_wait = 0;
      store_left = 0;
    end else begin
      if (snap.start) begin
        if (store_wait != 0 || store_left != 0) fail("snapshot start while streaming");
        store_bank     = int'(snap.bank);
        store_snapshot = int'(snap.snapshot);
        store_wait     = random_range(1, 12);
        store_k        = 0;
        store_starts++;
      end
      if (store_wait != 0) begin
        store_wait--;
        if (store_wait == 0) store_left = MODEL_SAMPLES;
      end
      if (store_left != 0) begin
        if (store_k == 0) first_sample_cycle.push_back(cycle);
        snap.valid  <= 1'b1;
        snap.sample <= snapshot_sample(salt, store_bank, store_snapshot, store_k);
        store_k++;
        store_left--;
      end else begin
        snap.valid <= 1'b0;
      end
    end
  end

  // Back end: partial-sum buffers, done stream and buffer release
  int psum_mem[PSUM_BUFFERS][PARTIALS][2];
  bit busy[PSUM_BUFFERS];
  bit hold_busy[PSUM_BUFFERS];
  int release_at[PSUM_BUFFERS];
  int release_delay;
  int done_ready_percent;
  acq_pass_t accepted[$];
  int accept_cycle[$];
  int write_count;
  int seen_samples;
  int close_cycle[$];
  int last_write_cycle;
  bit done_seen;
  int latency_errors;
  int expect_ms;
  int expect_hyp;
  int passes_done;

  always_comb begin
    for (int buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin
      buf_free[buffer] = !busy[buffer] && !hold_busy[buffer];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done.ready <= 1'b0;
    end else begin
      done.ready <= (random_range(1, 100) <= done_ready_percent);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin
        busy[buffer]       = 1'b0;
        release_at[buffer] = -1;
      end
      accepted.delete();
      accept_cycle.delete();
      write_count = 0;
      close_cycle.delete();
      done_seen  = 1'b0;
      expect_ms  = 0;
      expect_hyp = 0;
    end else begin
      // Note accepted passes with their buffer
      if (passes.valid && passes.ready) begin
        acq_pass_t offered;
        offered = passes.data;
        if (!buf_free[0] && !buf_free[1]) fail("pass accepted with no free buffer");
        accepted.push_back(offered);
        accept_cycle.push_back(cycle);
      end

      // Time each partial from the sample that closes it
      if (snap.start) seen_samples = 0;
      if (snap.valid) begin
        if (seen_samples % MODEL_MS_SAMPLES == MODEL_MS_SAMPLES - 1) close_cycle.push_back(cycle);
        seen_samples++;
      end
      if (psum.valid && psum.hyp == '0) begin
        if (close_cycle.size() == 0) begin
          fail("partial written before its closing sample");
        end else if (cycle - close_cycle[0] != READOUT_LATENCY) begin
          latency_errors++;
          fail($sformatf(
               "hyp 0 written %0d cycles after the closing sample, expected %0d",
               cycle - close_cycle[0],
               READOUT_LATENCY
               ));
        end
        if (close_cycle.size() != 0) void'(close_cycle.pop_front());
      end
      if (psum.valid) last_write_cycle = cycle;
      if (done.valid && !done_seen && cycle - last_write_cycle != 1) begin
        latency_errors++;
        fail($sformatf("done raised %0d cycles after the last write", cycle - last_write_cycle));
      end
      done_seen = done.valid;

      // Check the order of partial writes and keep them
      if (psum.valid) begin
        if (accepted.size() == 0) begin
          fail("partial written with no pass accepted");
        end else begin
          if (int'(psum.ms) != expect_ms || int'(psum.hyp) != expect_hyp) begin
            fail($sformatf(
                 "partial ms %0d hyp %0d, expected ms %0d hyp %0d",
                 psum.ms,
                 psum.hyp,
                 expect_ms,
                 expect_hyp
                 ));
          end
          if (release_at[psum.buffer] >= 0)
            fail($sformatf("write to buffer %0d while it is read", psum.buffer));
          psum_mem[psum.buffer][int'(psum.ms)*H+int'(psum.hyp)][0] = int'(psum.data.i);
          psum_mem[psum.buffer][int'(psum.ms)*H+int'(psum.hyp)][1] = int'(psum.data.q);
          busy[psum.buffer] = 1'b1;
          write_count++;
          expect_hyp++;
          if (expect_hyp == H) begin
            expect_hyp = 0;
            expect_ms  = (expect_ms + 1) % MODEL_MS;
          end
        end
      end

      // Take a finished pass
      if (done.valid && done.ready) begin
        acq_pass_t finished;
        finished = done.data;
        if (accepted.size() == 0) begin
          fail("done with no pass accepted");
        end else begin
          check_pass(accepted[0], finished);
          void'(accepted.pop_front());
          void'(accept_cycle.pop_front());
        end
        release_at[finished.psum_buffer] = cycle + release_delay;
        passes_done++;
      end

      // Release buffers after the read time
      for (int buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin
        if (release_at[buffer] >= 0 && cycle >= release_at[buffer]) begin
          busy[buffer]       = 1'b0;
          release_at[buffer] = -1;
        end
      end
    end
  end

  // Compare a finished pass with the model
  acq_array_model model;

  task automatic check_pass(acq_pass_t sent, acq_pass_t finished);
    acq_pass_t expected;
    int buffer;
    int hyps[$];
    int errors;
    expected = sent;
    buffer = int'(finished.psum_buffer);
    expected.psum_buffer = finished.psum_buffer;
    if (finished !== expected) fail("done pass differs from the pass sent");
    else
      pass_check($sformatf(
                 "done pass %0d (block %0d) matches, buffer %0d", passes_done, sent.block, buffer));
    if (write_count != PARTIALS)
      fail($sformatf("%0d partials written, expected %0d", write_count, PARTIALS));
    write_count = 0;

    // Compare every hypothesis
    for (int h = 0; h < H; h++) hyps.push_back(h);

    model.prepare(sent);
    errors = 0;
    foreach (hyps[index]) begin
      for (int m = 0; m < MODEL_MS; m++) begin
        cplx_t want;
        int got_i;
        int got_q;
        want  = model.partial(m, hyps[index]);
        got_i = psum_mem[buffer][m*H+hyps[index]][0];
        got_q = psum_mem[buffer][m*H+hyps[index]][1];
        if (got_i != want.I || got_q != want.Q) begin
          if (errors < 8) begin
            fail($sformatf(
                 "hyp %0d ms %0d: got (%0d, %0d), expected (%0d, %0d)",
                 hyps[index],
                 m,
                 got_i,
                 got_q,
                 want.I,
                 want.Q
                 ));
          end else begin
            checks_failed++;
          end
          errors++;
        end
      end
    end
    if (errors == 0) begin
      pass_check(
          $sformatf(
          "%0d partials of %0d hypotheses match the model", hyps.size() * MODEL_MS, hyps.size()));
    end
  endtask

  // Count accumulating cycles against the stream
  int accumulate_count;
  int sample_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      accumulate_count = 0;
      sample_count     = 0;
    end else begin
      if (accumulating) accumulate_count++;
      if (snap.valid) sample_count++;
    end
  end

  // Pass driver
  acq_pass_t to_send[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      passes.valid <= 1'b0;
    end else if (!passes.valid || passes.ready) begin
      if (to_send.size() != 0) begin
        passes.valid <= 1'b1;
        passes.data  <= to_send.pop_front();
      end else begin
        passes.valid <= 1'b0;
      end
    end
  end

  function automatic acq_pass_t make_pass(int block, int coarse, int fine, int code_doppler, int w,
                                          int p);
    acq_pass_t pass;
    pass                = '0;
    pass.bank           = 1'($urandom);
    pass.snapshot       = SNAP_IDX_W'($urandom);
    pass.block          = ACQ_BLOCK_W'(block);
    pass.base_phase     = CODE_PHASE_W'(block * H);
    pass.coarse_bin     = COARSE_W'(coarse);
    pass.carr_rate      = CARR_RATE_W'((16 * coarse + fine) * FINE_RATE);
    pass.code_rate      = CODE_RATE_W'(NOMINAL_RATE + code_doppler);
    pass.pilot_code.w   = PRIMARY_W_W'(w);
    pass.pilot_code.p   = PRIMARY_P_W'(p);
    pass.first_snapshot = 1'b1;
    pass.last_snapshot  = 1'b1;
    pass.power_shift    = 5'($urandom);
    pass.psum_buffer    = 1'($urandom);
    return pass;
  endfunction

  function automatic acq_pass_t random_pass(int block, int code_doppler);
    return make_pass(
        block,
        random_range(
            -5, 5
        ),
        random_range(
            -8, 7
        ),
        code_doppler,
        random_range(
            1, 5121
        ),
        random_range(
            1, 10243)
    );
  endfunction

  task automatic reset_all(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic wait_done(int count);
    while (passes_done < count) @(posedge clk);
  endtask

  // Offer one pass and wait for its result
  task automatic run_passes(acq_pass_t list[$]);
    int target;
    target = passes_done + list.size();
    foreach (list[index]) to_send.push_back(list[index]);
    wait_done(target);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_counts();
    if (latency_errors == 0) pass_check($sformatf("readout latency %0d cycles", READOUT_LATENCY));
    if (accumulate_count != sample_count) begin
      fail($sformatf(
           "accumulating for %0d cycles, %0d samples streamed", accumulate_count, sample_count));
    end else begin
      pass_check($sformatf("accumulating counted %0d cycles", accumulate_count));
    end
  endtask

  // Tests

  task automatic test_pass();
    acq_pass_t list[$];
    list.push_back(random_pass(random_range(1, ACQ_BLOCKS - 2), 0));
    run_passes(list);
    check_counts();
  endtask

  task automatic test_last_block();
    acq_pass_t list[$];
    list.push_back(make_pass(ACQ_BLOCKS - 1, 5, 7, 0, 5121, 10243));
    run_passes(list);
    check_counts();
  endtask

  task automatic test_doppler();
    acq_pass_t list[$];
    list.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), 3_400));
    list.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), -3_400));
    run_passes(list);
    check_counts();
  endtask

  // Two passes queued, the second must follow the first stream at once
  task automatic test_back_to_back();
    acq_pass_t list[$];
    int gap;
    int overhead;
    release_delay = 2_000;
    list.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), 0));
    list.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), 1_700));
    foreach (list[index]) to_send.push_back(list[index]);
    wait (first_sample_cycle.size() == 2);
    gap = first_sample_cycle[1] - first_sample_cycle[0] - MODEL_SAMPLES;
    if (gap > PASS_OVERHEAD_LIMIT) fail($sformatf("%0d cycles between sample streams", gap));
    else
      pass_check($sformatf("%0d cycles between sample streams, limit %0d", gap, PASS_OVERHEAD_LIMIT
                 ));
    overhead = gap;
    wait_done(2);
    repeat (4) @(posedge clk);
    $display("%s: array busy %0d of %0d cycles per pass", test_name, MODEL_SAMPLES,
             MODEL_SAMPLES + overhead);
    check_counts();
  endtask

  // No pass while both buffers are busy, then only the freed one
  task automatic test_buffer_wait();
    acq_pass_t list[$];
    int wait_cycles;
    release_delay = 5_000;
    hold_busy[0]  = 1'b1;
    hold_busy[1]  = 1'b1;
    to_send.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), 0));
    wait_cycles = random_range(1_000, 3_000);
    repeat (wait_cycles) begin
      @(posedge clk);
      if (passes.ready) fail("ready with both buffers busy");
      if (snap.start || psum.valid) fail("array active with both buffers busy");
    end
    if (accepted.size() == 0) pass_check($sformatf("pass held for %0d cycles", wait_cycles));
    @(negedge clk);
    hold_busy[1] = 1'b0;
    wait_done(1);
    if (accepted.size() == 0 && passes_done == 1) pass_check("pass ran in the freed buffer");

    // Keep buffer 0 held and buffer 1 unread, so the next pass must wait
    to_send.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), -900));
    repeat (200) @(posedge clk);
    if (accepted.size() != 0) fail("pass accepted before its buffer was released");
    else pass_check("second pass waits for the buffer release");
    @(negedge clk);
    hold_busy[0] = 1'b0;
    wait_done(2);
    repeat (4) @(posedge clk);
    check_counts();
  endtask

  // Reset in the middle of a pass, then a pass offered in the first cycle after reset
  task automatic test_reset();
    acq_pass_t list[$];
    int cut;
    to_send.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), 0));
    cut = random_range(100, MODEL_SAMPLES - 100);
    wait (store_k > cut);
    $display("%s: reset after %0d samples", test_name, cut);
    @(negedge clk);
    to_send.delete();
    rst_n = 1'b0;
    @(negedge clk);
    if (passes.ready) fail("ready during reset");
    else pass_check("not ready during reset");
    @(negedge clk);
    to_send.push_back(random_pass(random_range(0, ACQ_BLOCKS - 1), 2_000));
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!passes.valid || !passes.ready) fail("pass not taken in the first cycle after reset");
    else pass_check("pass taken in the first cycle after reset");
    passes_done = 0;
    wait_done(1);
    repeat (4) @(posedge clk);
    check_counts();
  endtask

  initial begin
    rst_n              = 1'b0;
    cycle              = 0;
    checks_passed      = 0;
    checks_failed      = 0;
    latency_errors     = 0;
    passes_done        = 0;
    hog_enable         = 1'b1;
    release_delay      = 100;
    done_ready_percent = 70;
    hold_busy[0]       = 1'b0;
    hold_busy[1]       = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "acq_array_pass";
    salt = int'($urandom);
    build_legendre();
    model = new(salt);
    $display("%s: %0d hypotheses, %0d code blocks, build %s", test_name, H, ACQ_BLOCKS, BUILD_NAME);
    reset_all(4);

    case (test_name)
      "acq_array_pass": test_pass();
      "acq_array_last_block": test_last_block();
      "acq_array_doppler": test_doppler();
      "acq_array_back_to_back": test_back_to_back();
      "acq_array_buffer_wait": test_buffer_wait();
      "acq_array_reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
    $finish;
  end

endmodule
