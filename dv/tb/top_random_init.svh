// Start from a random initial state

if (1) begin : top_random_init
  bit selected = kg_tb_test_pkg::picked("top_random_init");

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic logic [1:0] resp;
    automatic longint n;
    automatic int satellite;

    env.setup("top_random_init", 2_000_000);
    satellite = env.add_satellite(45.0);
    env.quiet = 1'b1;

    // Outputs known during reset, then a read in the first cycle after it
    fork
      env.power_up_with_read(value, resp);
      begin
        env.core_cycles(20);
        env.check(!$isunknown(
                  {
                    env.m_axi_awvalid,
                    env.m_axi_wvalid,
                    env.s_axil_awready,
                    env.s_axil_arready,
                    env.s_axil_bvalid,
                    env.s_axil_rvalid,
                    env.irq
                  }
                  ), "AXI valid and ready outputs known during reset");
        env.check(!env.m_axi_awvalid && !env.m_axi_wvalid && !env.s_axil_bvalid && !env.s_axil_rvalid,
                  "no transfer offered during reset");
      end
    join
    env.check(resp == AXI_RESP_OKAY && value == BLOCK_MAGIC, $sformatf("first read after reset gives %h", value));
    env.read("IRQ_STATUS", value);
    env.check((value & ~(32'd1 << IRQ_CODEGEN_READY)) == 0, $sformatf("interrupt status %h after reset", value));
    env.read("MGR_ACTIVE_LO", value);
    env.check(value == 0, $sformatf("no channel active after reset (%h)", value));
    env.read("CMD_STATUS", value);
    env.check(value == 0, $sformatf("command status %h after reset", value));
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      env.read("RING_WRITE_INDEX", value, ring);
      env.check(value == 0, $sformatf("ring %0d write index %0d after reset", ring, value));
    end

    // One tracking channel with every record checked
    env.wait_codegen_ready(300_000);
    env.read("LOOP_APPLY_DELAY", value);
    env.apply_delay = int'(value[15:0]);
    env.setup_rings(4096);
    env.calibrate(0);
    env.read_sample(n);
    env.start_on_satellite(3, satellite, 0, n + 1000);
    env.enable_measurements(n + 1500, 1000);
    repeat (6) begin
      env.samples(SAMPLE_RATE_HZ / 4000);
      env.drain(1'b1);
      $display("[%0d] %0d tracking and %0d measurement records checked, %0d failed", env.cycle, env.track_checked,
               env.meas_checked, env.failed);
    end
    env.check(env.track_count[3] >= 1 && env.meas_count[3] >= 10, $sformatf(
              "channel 3 gave %0d tracking and %0d measurement records", env.track_count[3], env.meas_count[3]));
    env.finish();
  end
end
