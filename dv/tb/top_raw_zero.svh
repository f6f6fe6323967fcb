// Raw capture of length zero after a counted one

if (1) begin : top_raw_zero
  bit selected = kg_tb_test_pkg::picked("top_raw_zero");

  localparam int BLOCK_CYCLES = (REAL_IF_INPUT ? 192 : 48) * CYCLES_PER_SAMPLE;
  localparam int DECIMATED_BLOCK_CYCLES = 96 * DECIMATION * CYCLES_PER_SAMPLE;

  task automatic wait_idle(int timeout_cycles);
    logic [31:0] status;
    int waited = 0;
    do begin
      env.read("RAW_STATUS", status);
      env.core_cycles(20);
      waited += 30;
    end while (status[env.shift("RAW_STATUS_BUSY")] && waited < timeout_cycles);
    env.check(!status[env.shift("RAW_STATUS_BUSY")], $sformatf("raw capture idle within %0d cycles", waited));
  endtask

  // One counted block, then a zero-length start that must clear the count and write nothing
  task automatic run_case(string name, bit decimated, int start_ahead);
    longint n;
    longint bursts;
    logic [31:0] blocks;
    logic [31:0] status;
    logic [31:0] write_index;
    logic [31:0] write_index_after;
    int entries;
    int block_cycles = decimated ? DECIMATED_BLOCK_CYCLES : BLOCK_CYCLES;

    $display("[%0d] %s: one-block capture, source %0d", env.cycle, name, decimated);
    env.raw_entries.delete();
    env.read_sample(n);
    env.arm_capture(0, decimated, n + 40, 1);
    env.wait_raw(1, 4 * block_cycles + 2000);
    wait_idle(4 * block_cycles);
    env.core_cycles(2000);
    env.read("RAW_BLOCKS", blocks);
    env.check(blocks == 1 && env.raw_entries.size() == 1, $sformatf(
              "%s: first capture counted %0d blocks, %0d written", name, blocks, env.raw_entries.size()));

    // Start a capture of zero blocks
    env.raw_entries.delete();
    bursts = env.u_memory.burst_count;
    env.read("RING_WRITE_INDEX", write_index, RING_RAW);
    env.read_sample(n);
    env.write("RAW_START_LO", 32'(n + start_ahead));
    env.write("RAW_START_HI", 32'((n + start_ahead) >> 32));
    env.write("RAW_LENGTH", 0);
    env.write("RAW_CTRL", 32'(decimated) << env.shift("RAW_CTRL_SOURCE"));
    env.write("RAW_CTRL", (1 << env.shift("RAW_CTRL_ARM")) | (32'(decimated) << env.shift("RAW_CTRL_SOURCE")));
    env.core_cycles(50);
    env.read("RAW_BLOCKS", blocks);
    env.read("RAW_STATUS", status);
    $display("[%0d] %s: zero-length capture, start %0d samples ahead: RAW_BLOCKS %0d, RAW_STATUS %h", env.cycle, name,
             start_ahead, blocks, status);
    env.check(blocks == 0, $sformatf("%s: RAW_BLOCKS %0d 50 cycles after a zero-length start, expected 0", name,
                                     blocks));
    env.check(!status[env.shift("RAW_STATUS_BUSY")], $sformatf("%s: RAW_STATUS %h, busy clear", name, status));

    // Give a block time to appear, wherever the start lies
    env.core_cycles(3 * block_cycles + (start_ahead > 0 ? start_ahead * CYCLES_PER_SAMPLE : 0));
    env.read("RAW_BLOCKS", blocks);
    env.read("RAW_STATUS", status);
    env.read("RING_WRITE_INDEX", write_index_after, RING_RAW);
    entries = env.raw_entries.size();
    env.check(blocks == 0 && !status[env.shift("RAW_STATUS_BUSY")], $sformatf(
              "%s: RAW_BLOCKS %0d and RAW_STATUS %h after %0d cycles", name, blocks, status, 3 * block_cycles));
    env.check(entries == 0 && env.u_memory.burst_count == bursts && write_index_after == write_index, $sformatf(
              "%s: %0d raw blocks, %0d bursts, ring write index %0d to %0d", name, entries,
              env.u_memory.burst_count - bursts, write_index, write_index_after));
    env.write("RAW_CTRL", 0);
  endtask

  initial if (selected) begin
    logic [31:0] blocks;
    longint n;

    env.setup("top_raw_zero", 600_000);
    void'(env.add_satellite(45.0));
    env.power_up();
    env.setup_rings(256);

    run_case("start in the past", 1'b0, -100);
    run_case("start ahead", 1'b1, 400);

    // Capture again after the zero-length one
    $display("[%0d] two-block capture after the zero-length one", env.cycle);
    env.raw_entries.delete();
    env.read_sample(n);
    env.arm_capture(0, 1'b0, n + 40, 2);
    env.wait_raw(2, 4 * BLOCK_CYCLES + 2000);
    wait_idle(4 * BLOCK_CYCLES);
    env.read("RAW_BLOCKS", blocks);
    env.check(blocks == 2 && env.raw_entries.size() == 2, $sformatf(
              "capture after the zero-length one counted %0d blocks, %0d written", blocks, env.raw_entries.size()));
    env.write("RAW_CTRL", 0);
    env.finish();
  end
end
