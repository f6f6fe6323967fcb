// Code generator with fetch units and lane stand-ins

module tb_codegen_harness
  import kg_pkg::*;
  import tb_codegen_pkg::*;
#(
    parameter string TEST_NAME = "codegen",
    parameter int    NUM_FETCH = 6,
    parameter int    WATCHDOG  = 2_000_000
);

  logic clk;
  logic rst_n;
  logic store_ready;
  logic [NUM_FETCH-1:0] lane_idle;
  int cycle;

  kg_code_rd_if #(.NUM_CLIENTS(NUM_FETCH)) code_rd ();

  kg_codegen #(
      .NUM_CLIENTS(NUM_FETCH)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(code_rd),
      .ready  (store_ready)
  );

  for (genvar lane = 0; lane < NUM_FETCH; lane++) begin : g_lane
    logic                             load_valid;
    slot_t                            load_slot;
    logic            [CHIP_IDX_W-1:0] load_chip;
    logic            [ SEC_IDX_W-1:0] load_sec_idx;
    primary_code_t                    load_data_code;
    primary_code_t                    load_pilot_code;
    secondary_code_t                  load_sec_code;
    logic                             load_ready;
    logic                             look_valid;
    slot_t                            look_slot;
    logic            [CHIP_IDX_W-1:0] look_chip;
    logic            [ SEC_IDX_W-1:0] look_sec_idx;
    logic                             chip_valid;
    logic            [           2:0] data_chips;
    logic            [           2:0] pilot_chips;
    logic                             sec_chip;
    logic                             chips_ok;

    kg_code_fetch u_fetch (
        .clk            (clk),
        .rst_n          (rst_n),
        .rd_req         (code_rd.req[lane]),
        .rd_store       (code_rd.store[lane]),
        .rd_addr        (code_rd.addr[lane]),
        .rd_gnt         (code_rd.gnt[lane]),
        .rd_rvalid      (code_rd.rvalid[lane]),
        .rd_data        (code_rd.rdata),
        .store_ready    (code_rd.ready),
        .load_valid     (load_valid),
        .load_slot      (load_slot),
        .load_chip      (load_chip),
        .load_sec_idx   (load_sec_idx),
        .load_data_code (load_data_code),
        .load_pilot_code(load_pilot_code),
        .load_sec_code  (load_sec_code),
        .load_ready     (load_ready),
        .look_valid     (look_valid),
        .look_slot      (look_slot),
        .look_chip      (look_chip),
        .look_sec_idx   (look_sec_idx),
        .chip_valid     (chip_valid),
        .data_chips     (data_chips),
        .pilot_chips    (pilot_chips),
        .sec_chip       (sec_chip),
        .chips_ok       (chips_ok)
    );

    tb_codegen_lane #(
        .LANE(lane)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .load_valid     (load_valid),
        .load_slot      (load_slot),
        .load_chip      (load_chip),
        .load_sec_idx   (load_sec_idx),
        .load_data_code (load_data_code),
        .load_pilot_code(load_pilot_code),
        .load_sec_code  (load_sec_code),
        .load_ready     (load_ready),
        .look_valid     (look_valid),
        .look_slot      (look_slot),
        .look_chip      (look_chip),
        .look_sec_idx   (look_sec_idx),
        .chip_valid     (chip_valid),
        .data_chips     (data_chips),
        .pilot_chips    (pilot_chips),
        .sec_chip       (sec_chip),
        .chips_ok       (chips_ok),
        .idle           (lane_idle[lane])
    );
  end

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Run until every job has been checked
  initial begin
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
    $display("%s: %0d passed, %0d failed", TEST_NAME, checks_passed, checks_failed);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", TEST_NAME, cycle);
  end

endmodule
