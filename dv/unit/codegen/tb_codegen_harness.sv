// Code generator with fetch units and lane stand-ins

module tb_codegen_harness
  import kg_pkg::*;
  import tb_codegen_pkg::*;
#(
    parameter string TEST_NAME = "codegen",
    parameter int    NUM_FETCH = 6,
    parameter int    WATCHDOG  = 2_000_000
);

  logic clk = 1'b0;
  logic rst_n;
  logic store_ready;
  logic [NUM_FETCH-1:0] lane_idle;
  int cycle;

  kg_code_rd_if #(.NUM_CLIENTS(NUM_FETCH)) code_rd ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) acq_rd ();
  kg_sec_rd_if sec_rd ();

  kg_codegen #(
      .NUM_CLIENTS(NUM_FETCH)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(code_rd),
      .acq_rd (acq_rd),
      .sec_rd (sec_rd),
      .ready  (store_ready)
  );

  // Keep the replica port asking on every cycle, the worst case for the lanes
  tb_codegen_side_clients #(
      .TEST_NAME(TEST_NAME)
  ) u_side (
      .clk   (clk),
      .rst_n (rst_n),
      .acq_rd(acq_rd),
      .sec_rd(sec_rd)
  );

  tb_codegen_lanes #(
      .NUM_FETCH(NUM_FETCH)
  ) u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .code_rd  (code_rd),
      .lane_idle(lane_idle)
  );

  // Clock and reset, only under the test named by +test, because every test has its own harness
  initial begin
    clk = 1'b0;
    if (kg_tb_test_pkg::picked(TEST_NAME)) forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Run until every job has been checked
  initial if (kg_tb_test_pkg::picked(TEST_NAME)) begin
    int total;
    int last_report;
    cycle = 0;
    rst_n = 1'b0;
    wait (setup_done);
    total = job_pool.size();
    $display("%s: %0d jobs on %0d fetch units", TEST_NAME, total, NUM_FETCH);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge store_ready);
    $display("%s: stores ready at cycle %0d", TEST_NAME, cycle);
    last_report = 0;
    forever begin
      @(negedge clk);
      if (job_pool.size() == 0 && (&lane_idle)) break;
      if (jobs_done - last_report >= 500) begin
        last_report = jobs_done;
        $display("%s: %0d of %0d jobs done at cycle %0d", TEST_NAME, jobs_done, total, cycle);
      end
    end
    repeat (4) @(negedge clk);
    if (jobs_done != total) begin
      checks_failed++;
      $error("%s: %0d jobs done, %0d expected", TEST_NAME, jobs_done, total);
    end
    $display("%s: %0d lookups with chips_ok low were allowed", TEST_NAME, lookups_skipped);
    u_side.report();
    $display("%s: %0d passed, %0d failed", TEST_NAME, checks_passed, checks_failed);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", TEST_NAME, cycle);
  end

endmodule
