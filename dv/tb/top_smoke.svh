// Top-level smoke test

if (1) begin : top_smoke
  bit selected = kg_tb_test_pkg::picked("top_smoke");

  longint pps_rises[$];
  longint pps_widths[$];
  longint pps_rise_cycle;

  // Time the 1PPS pulses in core cycles
  always @(posedge env.clk_core) begin
    if (env.pps_out && pps_rise_cycle < 0) begin
      pps_rise_cycle = env.cycle;
      pps_rises.push_back(env.cycle);
    end else if (!env.pps_out && pps_rise_cycle >= 0) begin
      pps_widths.push_back(env.cycle - pps_rise_cycle);
      pps_rise_cycle = -1;
    end
  end

  initial pps_rise_cycle = -1;

  // Time mark and 1PPS of the lite build
  task automatic check_timing();
    automatic longint sample_before;
    automatic longint sample_after;
    automatic logic [31:0] low;
    automatic logic [31:0] high;
    automatic logic [31:0] status;
    automatic longint n;
    automatic longint mark;
    automatic int period = 250;
    automatic int width = 12;

    env.read_sample(sample_before);
    env.u_mark.emit(longint'(env.random.range(20_000, 90_000)), 40_000);
    env.read_sample(sample_after);
    env.read("TMARK_SAMPLE_LO", low);
    env.read("TMARK_SAMPLE_HI", high);
    env.read("TMARK_STATUS", status);
    mark = {high[15:0], low};
    env.check(status[31:16] == 1 && status[4:0] < CYCLES_PER_SAMPLE && mark >= sample_before && mark <= sample_after,
              $sformatf(
              "time mark at sample %0d cycle %0d, count %0d, between samples %0d and %0d",
              mark,
              status[4:0],
              status[31:16],
              sample_before,
              sample_after
              ));

    env.read_sample(n);
    env.write("PPS_FIRST_LO", 32'(n + 400));
    env.write("PPS_FIRST_HI", 32'((n + 400) >> 32));
    env.write("PPS_PERIOD", period);
    env.check(env.pps_out === 1'b0, "1PPS low before it is enabled");
    pps_rises.delete();
    pps_widths.delete();
    env.write("PPS_CTRL", 1 | (7 << 8) | (width << 16));
    env.samples(400 + 4 * period);
    env.write("PPS_CTRL", 0);
    env.check(pps_rises.size() >= 4, $sformatf("%0d 1PPS pulses", pps_rises.size()));
    for (int i = 1; i < pps_rises.size(); i++) begin
      env.check(pps_rises[i] - pps_rises[i-1] == longint'(period * CYCLES_PER_SAMPLE), $sformatf(
                "1PPS pulse %0d follows the previous by %0d cycles", i, pps_rises[i] - pps_rises[i-1]));
    end
    foreach (pps_widths[i]) env.check(pps_widths[i] == width, $sformatf("1PPS width %0d cycles", pps_widths[i]));
  endtask

  initial if (selected) begin
    logic [31:0] value;
    logic [1:0] resp;
    longint first;
    longint second;
    longint first_cycle;

    env.setup("top_smoke", 400_000);
    void'(env.add_satellite(45.0));

    // Read the identity in the first cycle after reset ends
    $display("[%0d] reset", env.cycle);
    env.power_up_with_read(value, resp);
    env.check(resp == AXI_RESP_OKAY && value == BLOCK_MAGIC, $sformatf(
              "read in the first cycle after reset gives magic %h", value));

    env.read("BLOCK_VERSION", value);
    env.check(value[15:0] == BLOCK_VERSION, $sformatf("version %h", value));
    env.read("BUILD_ID", value);
    env.check(
        value[7:0] == 8'(BUILD_ID) && value[11:8] == 4'(NUM_ANTENNAS) && value[23:16] == 8'(NUM_CHANNELS) &&
              value[31:24] == 8'(CYCLES_PER_SAMPLE),
        $sformatf("build identity %h", value));
    env.read("BUILD_CONFIG", value);
    env.check(
        value[7:0] == 8'(SAMPLES_PER_CHIP) && value[11:8] == 4'(NUM_LANES) && value[15:12] == 4'(DECIMATION) &&
              value[16] == FULL_QMBOC && value[17] == REAL_IF_INPUT && value[18] == HAS_TIMING_PORTS,
        $sformatf("build configuration %h", value));
    env.read("BUILD_SIZES", value);
    env.check(value[15:0] == 16'(NUM_HYPOTHESES) && value[31:16] == 16'(SAMPLE_RATE_HZ / 1000), $sformatf(
              "build sizes %h", value));
    env.read("LOOP_APPLY_DELAY", value);
    env.check(value[15:0] == 16'(DEFAULT_APPLY_DELAY), $sformatf("apply delay %0d after reset", value[15:0]));

    // Unmapped address
    env.u_host.read_addr(16'h0FFC, value, resp);
    env.check(resp == AXI_RESP_SLVERR && value == 0, $sformatf("unmapped read answers %0d with %h", resp, value));

    env.wait_codegen_ready(200_000);
    env.read("IRQ_STATUS", value);
    env.check(value[IRQ_CODEGEN_READY], $sformatf("code generator interrupt status %h", value));

    // Sample counter runs at one per sample period
    env.read_sample(first);
    first_cycle = env.cycle;
    env.samples(500);
    env.read_sample(second);
    begin
      automatic longint expected = (env.cycle - first_cycle) / CYCLES_PER_SAMPLE;
      env.check(second - first >= expected - 2 && second - first <= expected + 2, $sformatf(
                "sample counter advanced %0d in %0d cycles", second - first, env.cycle - first_cycle));
    end
    env.read("STATUS", value);
    env.check(value[env.shift("STATUS_TIME_RUNNING")], "time running");
    env.read("FE_OVERFLOW", value, 0);
    env.check(value == 0, $sformatf("no overflow on antenna 0 (%0d)", value));

    if (HAS_TIMING_PORTS) check_timing();

    env.finish();
  end
end
