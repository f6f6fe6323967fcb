// 1PPS and time-mark test

module tb_mgr_timing;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import tb_mgr_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;
  longint cycle_count = 0;

  kg_slot_if slot ();
  logic time_mark_in;
  logic pps_out;
  pps_cfg_t pps_cfg;
  time_mark_status_t time_mark_status;
  logic time_mark_event;

  kg_timing dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot            (slot),
      .time_mark_in    (time_mark_in),
      .pps_out         (pps_out),
      .pps_cfg         (pps_cfg),
      .time_mark_status(time_mark_status),
      .time_mark_event (time_mark_event)
  );

  always #5 clk = ~clk;

  // Watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "tb_mgr_timing: watchdog expired at cycle %0d", cycle_count);
  end

  // Slot bus
  sample_n_t sample_now = 48'h0001_0000_0000 - 48'd200;
  int slot_cycle = 0;

  assign slot.sample_n = sample_now;
  assign slot.cycle = CYCLE_IN_SLOT_W'(slot_cycle);
  assign slot.slot_start = (slot_cycle == 0);
  assign slot.sample = '0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (slot_cycle == CYCLES_PER_SAMPLE - 1) begin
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
      $error("%s", what);
    end
  endtask

  // Pulse monitor: the rise follows the programmed slot cycle by one register
  sample_n_t prev_sample;
  int prev_cycle;
  logic prev_pps;
  int high_count;
  sample_n_t rise_sample[$];
  int rise_cycle[$];
  int widths[$];

  always @(posedge clk) begin
    prev_pps <= pps_out;
    if (pps_out && !prev_pps) begin
      rise_sample.push_back(prev_sample);
      rise_cycle.push_back(prev_cycle);
      high_count <= 1;
    end else if (pps_out) begin
      high_count <= high_count + 1;
    end else if (prev_pps) begin
      widths.push_back(high_count);
    end
    prev_sample <= sample_now;
    prev_cycle  <= slot_cycle;
  end

  task automatic run_pps(longint ahead, int period, int cycle, int width, int pulses);
    sample_n_t first;
    @(negedge clk);
    pps_cfg.enable = 1'b0;
    @(negedge clk);
    first = sample_now + SAMPLE_N_W'(ahead);
    pps_cfg.first_sample = first;
    pps_cfg.period = period;
    pps_cfg.cycle = CYCLE_IN_SLOT_W'(cycle);
    pps_cfg.width = 16'(width);
    @(negedge clk);
    rise_sample.delete();
    rise_cycle.delete();
    widths.delete();
    pps_cfg.enable = 1'b1;
    repeat (int'((ahead + longint'(period) * longint'(pulses - 1) + 1) * CYCLES_PER_SAMPLE) + width + 4) @(posedge clk);
    @(negedge clk);
    pps_cfg.enable = 1'b0;
    repeat (4) @(posedge clk);
    check(rise_sample.size() == pulses, $sformatf(
          "period %0d cycle %0d width %0d: %0d pulses, expected %0d", period, cycle, width, rise_sample.size(), pulses
          ));
    foreach (rise_sample[k]) begin
      check(rise_sample[k] == first + SAMPLE_N_W'(longint'(period) * k) && rise_cycle[k] == cycle, $sformatf(
            "pulse %0d at sample %0d cycle %0d, expected sample %0d cycle %0d",
            k,
            rise_sample[k] - first,
            rise_cycle[k],
            longint'(period) * k,
            cycle
            ));
    end
    foreach (widths[k]) begin
      check(widths[k] == width, $sformatf("pulse %0d width %0d, expected %0d", k, widths[k], width));
    end
    $display("1PPS period %0d samples, cycle %0d, width %0d: %0d pulses checked", period, cycle, width,
             rise_sample.size());
  endtask

  // Raise the time mark at a random point inside a cycle
  task automatic mark_once(output sample_n_t mark_sample, output int mark_cycle);
    @(posedge clk);
    // Land the edge away from the clock edges
    /* verilator lint_off ZERODLY */
    #(1 + $urandom_range(8));
    /* verilator lint_on ZERODLY */
    mark_sample  = sample_now;
    mark_cycle   = slot_cycle;
    time_mark_in = 1'b1;
    repeat (2 + $urandom_range(5)) @(posedge clk);
    #3;
    time_mark_in = 1'b0;
    repeat (2 + $urandom_range(30)) @(posedge clk);
  endtask

  int mark_events = 0;

  always @(posedge clk) begin
    if (rst_n && time_mark_event) mark_events++;
  end

  initial begin
    int unsigned seed;
    string seed_name;
    sample_n_t mark_sample;
    int mark_cycle;
    int events_before;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("tb_mgr_timing: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);
    pps_cfg = '0;
    time_mark_in = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Time mark in the first cycle after reset
    mark_once(mark_sample, mark_cycle);
    repeat (4) @(posedge clk);
    check(
        time_mark_status.count == 16'd1 && time_mark_status.sample_n == mark_sample &&
          int'(time_mark_status.cycle) == mark_cycle,
        "time mark after reset");

    // Pulses at programmed samples and cycles
    run_pps(10, 7, 0, 1, 4);
    run_pps(3, 5, CYCLES_PER_SAMPLE - 1, 3, 5);
    for (int k = 0; k < 6; k++) begin
      int period;
      period = 3 + $urandom_range(20);
      run_pps(2 + longint'($urandom_range(20)), period, $urandom_range(CYCLES_PER_SAMPLE - 1), 1 + $urandom_range(
              (period - 1) * CYCLES_PER_SAMPLE - 8), 3 + $urandom_range(3));
    end

    // Zero width and single pulse
    run_pps(5, 4, 2, 0, 0);
    @(negedge clk);
    pps_cfg.first_sample = sample_now + SAMPLE_N_W'(4);
    pps_cfg.period = 0;
    pps_cfg.width = 16'd2;
    rise_sample.delete();
    @(negedge clk);
    pps_cfg.enable = 1'b1;
    repeat (40 * CYCLES_PER_SAMPLE) @(posedge clk);
    check(rise_sample.size() == 1, $sformatf("period zero gave %0d pulses", rise_sample.size()));

    // Disable in mid-pulse
    @(negedge clk);
    pps_cfg.enable = 1'b0;
    pps_cfg.first_sample = sample_now + SAMPLE_N_W'(3);
    pps_cfg.period = 100;
    pps_cfg.width = 16'd500;
    @(negedge clk);
    @(negedge clk);
    pps_cfg.enable = 1'b1;
    wait (pps_out);
    repeat (10) @(posedge clk);
    @(negedge clk);
    pps_cfg.enable = 1'b0;
    @(posedge clk);
    #1;
    check(!pps_out, "disable lowers the output in the next cycle");

    // Time marks at random phases
    for (int k = 0; k < 40; k++) begin
      events_before = mark_events;
      mark_once(mark_sample, mark_cycle);
      check(mark_events == events_before + 1, "one time-mark event per edge");
      check(time_mark_status.sample_n == mark_sample && int'(time_mark_status.cycle) == mark_cycle, $sformatf(
            "time mark at sample %0d cycle %0d, expected %0d cycle %0d",
            time_mark_status.sample_n,
            time_mark_status.cycle,
            mark_sample,
            mark_cycle
            ));
    end
    check(time_mark_status.count == 16'd41, $sformatf("time-mark count %0d", time_mark_status.count));
    $display("time mark: %0d edges checked", mark_events);

    $display("tb_mgr_timing: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
