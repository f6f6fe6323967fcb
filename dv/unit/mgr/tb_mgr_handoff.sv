// Handoff arithmetic test

module tb_mgr_handoff;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import tb_mgr_pkg::*;

  `include "tb_mgr_harness.svh"

  localparam longint DELTA_LIMIT = 64'sd1 <<< 24;

  // Watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_mgr_handoff: watchdog expired at cycle %0d", cycle_count);
  end

  // Pick a signed reference offset, with weight on the edges
  function automatic longint pick_delta();
    case ($urandom_range(
        9
    ))
      0: return DELTA_LIMIT - 1;
      1: return -(DELTA_LIMIT - 1);
      2: return longint'($urandom_range(64));
      3: return -longint'($urandom_range(64));
      4: return longint'($urandom_range(32'hFF_FFFF));
      5: return -longint'($urandom_range(32'hFF_FFFF));
      default: return longint'($urandom_range(32'h1FF_FFFF)) - (DELTA_LIMIT - 1);
    endcase
  endfunction

  // Place the reference phase near the wraps now and then
  function automatic host_cmd_t shape_start(host_cmd_t cmd);
    case ($urandom_range(
        7
    ))
      0: cmd.ref_chip = CHIP_IDX_W'(PRIMARY_LEN - 1 - $urandom_range(3));
      1: cmd.ref_chip = CHIP_IDX_W'($urandom_range(3));
      2: cmd.ref_sec_idx = SEC_IDX_W'(SECONDARY_LEN - 1);
      3: cmd.ref_sec_idx = '0;
      4: cmd.carr_rate = 32'sh8000_0000;
      5: cmd.carr_rate = 32'sh7FFF_FFFF;
      6: cmd.carr_rate = -$signed(32'($urandom_range(1540 * 4)));
      default: ;
    endcase
    if ($urandom_range(3) == 0) cmd.ref_code_frac = ($urandom_range(1) != 0) ? 32'hFFFF_FFFF : 32'h0;
    return cmd;
  endfunction

  task automatic start_channel(int channel, longint delta, bit frozen);
    host_cmd_t cmd;
    if (model_active[channel]) issue(blank_cmd(HOST_CMD_STOP, channel));
    cmd = shape_start(random_start(channel));
    cmd.ref_sample = sample_now + SAMPLE_N_W'(START_MARGIN) - SAMPLE_N_W'(delta);
    if (!frozen) cmd.ref_sample = cmd.ref_sample + SAMPLE_N_W'($urandom_range(3));
    issue(cmd);
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    host_cmd_t cmd;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("tb_mgr_handoff: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);
    host_cmds.valid = 1'b0;
    host_cmds.data = '0;
    loss_events.valid = 1'b0;
    loss_events.data = '0;
    model_reset();

    // Command in the first cycle after reset
    do_reset();
    start_channel(0, 100, 0);
    compare_outputs("first cycle after reset");

    // Exact offsets with time stopped
    time_running = 1'b0;
    for (int k = 0; k < 300; k++) begin
      start_channel(k % NUM_CHANNELS, pick_delta(), 1);
    end
    compare_outputs("random offsets, time stopped");

    // Corners of the chip, millisecond and secondary wraps
    begin
      longint period_samples;
      longint offsets[$];
      int corner_count;
      period_samples = longint'(PRIMARY_LEN) * SAMPLES_PER_CHIP;
      offsets = '{
          0,
          1,
          -1,
          2,
          -2,
          period_samples,
          -period_samples,
          period_samples + 1,
          -period_samples - 1,
          2 * period_samples,
          -2 * period_samples,
          longint'(CHIPS_PER_MS) * SAMPLES_PER_CHIP,
          -longint'(CHIPS_PER_MS) * SAMPLES_PER_CHIP
      };
      corner_count = 0;
      foreach (offsets[k]) begin
        for (int corner = 0; corner < 8; corner++) begin
          int channel;
          channel = corner_count % NUM_CHANNELS;
          if (model_active[channel]) issue(blank_cmd(HOST_CMD_STOP, channel));
          cmd = random_start(channel);
          cmd.ref_sec_idx = (corner[0]) ? SEC_IDX_W'(SECONDARY_LEN - 1) : '0;
          cmd.ref_chip = (corner[1]) ? CHIP_IDX_W'(PRIMARY_LEN - 1) : CHIP_IDX_W'(CHIPS_PER_MS - 1);
          cmd.ref_code_frac = (corner[2]) ? 32'hFFFF_FFF0 : 32'h0000_0010;
          cmd.carr_rate = (corner[2]) ? 32'sd1540 : -32'sd1541;
          cmd.ref_sample = sample_now + SAMPLE_N_W'(START_MARGIN) - SAMPLE_N_W'(offsets[k]);
          issue(cmd);
          corner_count++;
        end
      end
      compare_outputs($sformatf("wrap corners, %0d starts", corner_count));
    end

    // Offsets at and past the limit
    start_channel(1, DELTA_LIMIT - 1, 1);
    start_channel(2, -(DELTA_LIMIT - 1), 1);
    start_channel(3, DELTA_LIMIT, 1);
    start_channel(3, -DELTA_LIMIT, 1);
    start_channel(3, DELTA_LIMIT * 4, 1);
    start_channel(3, 0, 1);
    compare_outputs("offset limits");

    // Reference outside the code
    cmd = random_start(4);
    issue(blank_cmd(HOST_CMD_STOP, 4));
    cmd.ref_sample = sample_now;
    cmd.ref_chip   = CHIP_IDX_W'(PRIMARY_LEN);
    issue(cmd);
    cmd.ref_chip = '0;
    cmd.ref_sec_idx = SEC_IDX_W'(SECONDARY_LEN);
    issue(cmd);
    compare_outputs("reference out of range");

    // Back-to-back commands with time running and slow outputs
    time_running   = 1'b1;
    lane_ready_pct = 30;
    loop_ready_pct = 50;
    for (int k = 0; k < 4 * NUM_CHANNELS; k++) begin
      start_channel(k % NUM_CHANNELS, pick_delta(), 0);
    end
    compare_outputs("back-to-back, time running");
    lane_ready_pct = 100;
    loop_ready_pct = 100;
    for (int k = 0; k < 2 * NUM_CHANNELS; k++) begin
      start_channel(k % NUM_CHANNELS, pick_delta(), 0);
    end
    compare_outputs("back-to-back, outputs ready");

    check(status.cmd_error_count == COUNT_W'(expect_errors), $sformatf(
          "error count %0d, expected %0d", status.cmd_error_count, expect_errors));
    $display("tb_mgr_handoff: %0d floating-point cross-checks", real_checks);
    $display("tb_mgr_handoff: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
