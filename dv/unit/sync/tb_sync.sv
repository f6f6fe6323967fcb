// Secondary-code synchronizer testbench

module tb_sync;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import tb_codegen_pkg::*;

  // Testbench processes update their own state in order, with blocking assignments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */

  localparam int WATCHDOG = 1_500_000;
  localparam int SERVICE_SLACK = 24;
  localparam int LANE_JOBS_KEPT = 24;

  typedef struct {
    sync_req_t    request;
    sync_result_t expected;
    int           accepted;
  } item_t;

  logic clk;
  logic rst_n;
  logic store_ready;
  logic [NUM_LANES-1:0] lane_idle;
  int cycle;
  string test_name;

  kg_code_rd_if #(.NUM_CLIENTS(NUM_LANES)) code_rd ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) acq_rd ();
  kg_sec_rd_if sec_rd ();
  kg_sec_rd_if unused_sec_rd ();
  kg_stream_if #(.T(sync_req_t)) requests ();
  kg_stream_if #(.T(sync_result_t)) results ();
  loop_global_cfg_t cfg;

  kg_codegen #(
      .NUM_CLIENTS(NUM_LANES)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(code_rd),
      .acq_rd (acq_rd),
      .sec_rd (sec_rd),
      .ready  (store_ready)
  );

  kg_sec_sync u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .requests(requests),
      .results (results),
      .sec_rd  (sec_rd),
      .cfg     (cfg)
  );

  // Every lane and the acquisition replica read the stores meanwhile
  tb_codegen_lanes #(
      .NUM_FETCH(NUM_LANES)
  ) u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .code_rd  (code_rd),
      .lane_idle(lane_idle)
  );

  tb_codegen_side_clients #(
      .TEST_NAME ("sync"),
      .SYNC_READS(1'b0)
  ) u_replica (
      .clk   (clk),
      .rst_n (rst_n),
      .acq_rd(acq_rd),
      .sec_rd(unused_sec_rd)
  );

  assign unused_sec_rd.rdata = '0;
  assign unused_sec_rd.ready = 1'b0;

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", test_name, cycle);
  end

  function automatic void fail(string message);
    checks_failed++;
    $error("%s: %s", test_name, message);
  endfunction

  // Reference model: correlate the ±1 signs with the ±1 code at every offset
  function automatic sync_result_t model(sync_req_t request, loop_global_cfg_t settings);
    sync_result_t result;
    int n;
    int start;
    int code_sign[REF_SECONDARY_LEN];
    int score[2*REF_SECONDARY_LEN];
    int best;
    int best_at;
    int second;
    n = int'(request.count);
    if (n < 1) n = 1;
    if (n > SYNC_MAX_SIGNS) n = SYNC_MAX_SIGNS;
    start = int'(request.start_idx) % REF_SECONDARY_LEN;
    for (int k = 0; k < REF_SECONDARY_LEN; k++) begin
      code_sign[k] = secondary_chip(k, int'(request.sec_code.w), int'(request.sec_code.p)) ? -1 : 1;
    end
    for (int offset = 0; offset < REF_SECONDARY_LEN; offset++) begin
      int correlation;
      correlation = 0;
      for (int i = 0; i < n; i++) begin
        correlation += (request.signs[i] ? 1 : -1) * code_sign[(start+i+offset)%REF_SECONDARY_LEN];
      end
      score[2*offset]   = (n + correlation) / 2;
      score[2*offset+1] = (n - correlation) / 2;
    end
    best_at = 0;
    for (int k = 1; k < 2 * REF_SECONDARY_LEN; k++) if (score[k] > score[best_at]) best_at = k;
    best   = score[best_at];
    second = 0;
    for (int k = 0; k < 2 * REF_SECONDARY_LEN; k++) if (k != best_at && score[k] > second) second = score[k];
    result.channel      = request.channel;
    result.gen          = request.gen;
    result.found        = (best >= int'(settings.sync_threshold)) && (best - second >= int'(settings.sync_margin));
    result.offset       = SEC_IDX_W'(best_at / 2);
    result.polarity     = best_at[0];
    result.best_score   = SYNC_COUNT_W'(best);
    result.second_score = SYNC_COUNT_W'(second);
    return result;
  endfunction

  // Signs of a channel whose true index is start + offset, with flips at a rate in percent
  function automatic sync_req_t make_request(int channel, int gen, int w, int p, int count, int start, int offset,
                                             bit polarity, int error_percent);
    sync_req_t request;
    int index;
    request = '0;
    request.channel    = channel_t'(channel);
    request.gen        = gen_t'(gen);
    request.sec_code.w = SECONDARY_W_W'(w);
    request.sec_code.p = SECONDARY_P_W'(p);
    request.count      = SYNC_COUNT_W'(count);
    request.start_idx  = SEC_IDX_W'(start);
    for (int i = 0; i < SYNC_MAX_SIGNS; i++) begin
      index = (start + i + offset) % REF_SECONDARY_LEN;
      request.signs[i] = !secondary_chip(index, w, p) ^ polarity ^ (random_range(0, 99) < error_percent);
    end
    return request;
  endfunction

  // Request driver and result monitor
  item_t to_send[$];
  item_t in_flight[$];
  int results_seen;
  int results_found;
  int results_inverted;
  int result_ready_percent;
  int last_service;
  int worst_service_excess;
  logic request_taken;
  logic result_taken;
  sync_result_t result_data;

  initial begin
    requests.valid = 1'b0;
    requests.data = '0;
    results.ready = 1'b0;
    result_ready_percent = 100;
    results_seen = 0;
    results_found = 0;
    results_inverted = 0;
    worst_service_excess = -1_000_000;
  end

  always @(posedge clk) begin
    request_taken <= requests.valid && requests.ready;
    result_taken  <= results.valid && results.ready;
    result_data   <= results.data;
  end

  always @(negedge clk) begin
    item_t item;
    if (request_taken && rst_n) begin
      item = to_send.pop_front();
      item.accepted = cycle;
      in_flight.push_back(item);
    end
    if (result_taken && rst_n) check_result(result_data);
    requests.valid = (to_send.size() > 0);
    if (to_send.size() > 0) requests.data = to_send[0].request;
    results.ready = (random_range(0, 99) < result_ready_percent);
  end

  task automatic check_result(sync_result_t got);
    item_t item;
    if (in_flight.size() == 0) begin
      fail($sformatf("result with nothing in flight: channel %0d", got.channel));
      return;
    end
    item = in_flight.pop_front();
    results_seen++;
    if (item.expected.found) results_found++;
    if (item.expected.polarity) results_inverted++;
    if (got !== item.expected) begin
      fail($sformatf(
           "channel %0d gen %0d: got found %0d offset %0d polarity %0d scores %0d/%0d, expected %0d %0d %0d %0d/%0d",
           got.channel, got.gen, got.found, got.offset, got.polarity, got.best_score, got.second_score,
           item.expected.found, item.expected.offset, item.expected.polarity, item.expected.best_score,
           item.expected.second_score));
    end else begin
      checks_passed++;
    end
    last_service = cycle - item.accepted;
  endtask

  // Queue a request and its expected result
  task automatic send(sync_req_t request);
    item_t item;
    item.request  = request;
    item.expected = model(request, cfg);
    item.accepted = -1;
    to_send.push_back(item);
  endtask

  task automatic wait_idle();
    while (to_send.size() > 0 || in_flight.size() > 0) @(negedge clk);
  endtask

  // Keep the lanes loaded with random channels
  bit lanes_busy;

  initial lanes_busy = 1'b0;

  always @(negedge clk) begin
    job_t job;
    if (lanes_busy && job_pool.size() < LANE_JOBS_KEPT) begin
      job = default_job(jobs_started + job_pool.size() + 1000);
      job.data_w = random_range(1, 5121);
      job.data_p = random_range(1, REF_PRIMARY_N);
      job.pilot_w = random_range(1, 5121);
      job.pilot_p = random_range(1, REF_PRIMARY_N);
      job.sec_w = random_range(1, 1803);
      job.sec_p = random_range(1, REF_SECONDARY_N);
      job.chip0 = random_range(0, REF_PRIMARY_LEN - 1);
      job.sec0 = random_range(0, REF_SECONDARY_LEN - 1);
      job.chip_period = random_range(8, 12);
      job.sec_period = random_range(8, 16);
      job.chip_phase = random_range(0, job.chip_period - 1);
      job.sec_phase = random_range(0, job.sec_period - 1);
      job.lookups = random_range(400, 1200);
      job_pool.push_back(job);
    end
  end

  task automatic stop_lanes();
    lanes_busy = 1'b0;
    job_pool.delete();
    while (!(&lane_idle)) @(negedge clk);
  endtask

  task automatic set_cfg(int threshold, int margin);
    cfg.sync_threshold = SYNC_COUNT_W'(threshold);
    cfg.sync_margin    = SYNC_COUNT_W'(margin);
  endtask

  function automatic int random_error_percent();
    int rates[5] = '{0, 5, 15, 30, 50};
    return rates[random_range(0, 4)];
  endfunction

  // Random (w, p), offsets, polarities and sign error rates, with lanes and replica reading
  task automatic test_random();
    int count;
    lanes_busy = 1'b1;
    result_ready_percent = 70;
    for (int batch = 0; batch < 20; batch++) begin
      set_cfg(random_range(40, 110), random_range(4, 30));
      for (int k = 0; k < 3; k++) begin
        count = (k == 0) ? SYNC_MAX_SIGNS : random_range(1, SYNC_MAX_SIGNS);
        send(make_request(random_range(0, NUM_CHANNELS - 1), random_range(0, 255), random_range(1, 1803),
                          random_range(1, REF_SECONDARY_N), count, random_range(0, REF_SECONDARY_LEN - 1),
                          random_range(0, REF_SECONDARY_LEN - 1), random_range(0, 1), random_error_percent()));
      end
      wait_idle();
      $display("%s: batch %0d done at cycle %0d, %0d results checked", test_name, batch, cycle, results_seen);
    end
  endtask

  // Corner cases one at a time, measuring the service time
  task automatic corner(string label, sync_req_t request);
    int count;
    send(request);
    wait_idle();
    count = int'(request.count);
    if (count < 1) count = 1;
    if (count > SYNC_MAX_SIGNS) count = SYNC_MAX_SIGNS;
    if (last_service - (REF_SECONDARY_LEN + count) > worst_service_excess) begin
      worst_service_excess = last_service - (REF_SECONDARY_LEN + count);
    end
    if (last_service > REF_SECONDARY_LEN + count + SERVICE_SLACK) begin
      fail($sformatf("%s took %0d cycles", label, last_service));
    end
    $display("%s: %s in %0d cycles", test_name, label, last_service);
  endtask

  task automatic test_corners();
    lanes_busy = 1'b1;
    result_ready_percent = 100;
    set_cfg(100, 20);
    corner("N = 128 from index 1799", make_request(1, 1, 796, 156, 128, 1799, 0, 0, 0));
    corner("N = 128 from index 1799, inverted", make_request(2, 2, 156, 127, 128, 1799, 1799, 1, 5));
    corner("window across chip 1799 to 0", make_request(3, 3, 1803, 3607, 64, 1700, 50, 0, 0));
    corner("p = 3607 and w = 1803", make_request(4, 4, 1803, 3607, 128, 0, 1234, 1, 0));
    corner("p = 1 and w = 1", make_request(5, 5, 1, 1, 128, 900, 899, 0, 10));
    corner("pointer at the store end", make_request(6, 6, 100, 3584, 128, 22, 0, 0, 0));
    set_cfg(1, 0);
    corner("N = 1", make_request(7, 7, 500, 2000, 1, 5, 17, 0, 0));
    corner("N = 2", make_request(8, 8, 501, 2001, 2, 1799, 3, 1, 0));
    set_cfg(20, 3);
    corner("N = 24 with 30 percent errors", make_request(9, 9, 77, 3000, 24, 400, 600, 1, 30));
    corner("N = 0 taken as 1", make_request(10, 10, 78, 3001, 0, 400, 601, 0, 0));
    corner("N = 200 taken as 128", make_request(11, 11, 79, 3002, 200, 401, 602, 1, 0));
    corner("start index 2000 taken modulo 1800", make_request(12, 12, 80, 3003, 100, 2000, 10, 0, 0));
    set_cfg(128, 0);
    corner("threshold equal to a clean score", make_request(13, 13, 81, 3004, 128, 1, 2, 0, 0));
    set_cfg(129, 0);
    corner("threshold above N", make_request(14, 14, 82, 3005, 128, 1, 2, 0, 0));
    $display("%s: worst service time is 1800 + N + %0d cycles", test_name, worst_service_excess);
  endtask

  // Requests from many channels queue behind a held result port
  task automatic test_queue();
    lanes_busy = 1'b1;
    set_cfg(90, 10);
    result_ready_percent = 0;
    for (int k = 0; k < 10; k++) begin
      send(make_request(k, 40 + k, random_range(1, 1803), random_range(1, REF_SECONDARY_N), random_range(96, 128),
                        random_range(0, REF_SECONDARY_LEN - 1), random_range(0, REF_SECONDARY_LEN - 1),
                        random_range(0, 1), 5));
    end
    repeat (6000) @(negedge clk);
    $display("%s: %0d requests still to send while results are held", test_name, to_send.size());
    if (to_send.size() == 0) fail("the queue took every request while results were held");
    result_ready_percent = 20;
    wait_idle();
    $display("%s: %0d results checked in order at cycle %0d", test_name, results_seen, cycle);
  endtask

  // Reset in the middle of a search, then a request in the first cycle after reset
  task automatic test_reset();
    sync_req_t request;
    result_ready_percent = 100;
    set_cfg(100, 10);
    send(make_request(20, 1, 321, 1234, 128, 100, 200, 0, 0));
    send(make_request(21, 2, 322, 1235, 128, 100, 200, 1, 0));
    wait (in_flight.size() == 1);
    repeat (random_range(200, 1500)) @(negedge clk);
    $display("%s: reset in mid-search at cycle %0d", test_name, cycle);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (requests.ready) fail("request port ready in reset");
    if (results.valid) fail("result valid in reset");
    to_send.delete();
    in_flight.delete();
    request = make_request(22, 3, 323, 1236, 100, 1799, 1000, 1, 5);
    send(request);
    requests.valid = 1'b1;
    requests.data = request;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!request_taken) fail("request not taken in the first cycle after reset");
    else checks_passed++;
    wait_idle();
    $display("%s: request after reset checked at cycle %0d", test_name, cycle);
  endtask

  initial begin
    string seed_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sync_random";
    setup(test_name);
    cfg = '0;
    cfg.apply_delay = 16'(DEFAULT_APPLY_DELAY);
    cfg.sync_enable = 1'b1;
    cfg.sync_signs = SYNC_COUNT_W'(SYNC_MAX_SIGNS);
    rst_n = 1'b0;
    setup_done = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("%s: %0d lanes, waiting for the stores", test_name, NUM_LANES);
    wait (store_ready);
    $display("%s: stores ready at cycle %0d", test_name, cycle);
    case (test_name)
      "sync_random":  test_random();
      "sync_corners": test_corners();
      "sync_queue":   test_queue();
      "sync_reset":   test_reset();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase
    stop_lanes();
    $display("%s: %0d results, %0d found, %0d inverted", test_name, results_seen, results_found, results_inverted);
    u_replica.report();
    $display("%s: %0d lanes jobs checked alongside", test_name, jobs_done);
    if (results_seen == 0) fail("no result seen");
    $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
    $finish;
  end

endmodule
