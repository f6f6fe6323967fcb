// Read resets with the write clock stopped

if (1) begin : afifo_stopped_clock
  bit selected = kg_tb_test_pkg::picked("afifo_stopped_clock");

  // Core cycles the write clock stays stopped after a read reset, well past the read settling time
  localparam int STOP_CYCLES = 200;

  localparam int MODE_IDLE = 0;
  localparam int MODE_WRITE_RESET = 1;

  longint stops;

  // Reset the read side with the write clock stopped, on an idle FIFO or inside a write reset
  // A write reset is released while the clock is stopped in half the rounds, and after the
  // restart in the others.
  task automatic stopped_round(input int mode, input int round);
    longint edges_before;
    bit     release_stopped;

    pop_rule = rng.chance(0.5) ? POP_DRAIN : POP_HOLD;
    settle(rng.range(DEPTH, 2 * DEPTH));
    release_stopped = rng.chance(0.5);

    if (mode == MODE_WRITE_RESET) begin
      @(posedge wr_clk);
      wr_rst_n <= 1'b0;
      repeat (rng.range(0, 2)) @(posedge wr_clk);
    end
    stop_write_clock();
    edges_before = write_edges;

    repeat (rng.range(1, 4 * CYCLES_PER_SAMPLE)) @(posedge rd_clk);
    #1;
    reset_read(rng.chance(0.5) ? 1 : rng.range(2, 3 * CYCLES_PER_SAMPLE));
    pop_rule = POP_DRAIN;
    repeat (STOP_CYCLES + rng.range(0, 2 * CYCLES_PER_SAMPLE)) @(posedge rd_clk);
    if (mode == MODE_WRITE_RESET && release_stopped) wr_rst_n = 1'b1;
    repeat (rng.range(0, 2 * CYCLES_PER_SAMPLE)) @(posedge rd_clk);
    #1;

    // Check that the stop held and that the read side waits for the write side
    check(write_edges == edges_before, $sformatf("%0d write edges in a stop", write_edges - edges_before));
    check(rd_busy, $sformatf("read side left its flush with the write clock stopped in round %0d", round));

    restart_write_clock();
    if (mode == MODE_WRITE_RESET && !release_stopped) begin
      repeat (rng.range(0, 3)) @(posedge wr_clk);
      wr_rst_n <= 1'b1;
    end
    stops++;
  endtask

  initial begin
    if (selected) begin
      start();
      settle(2 * RESTART_BOUND);

      // Reset the read side with the write clock stopped on an idle FIFO
      $display("afifo_stopped_clock: read resets with the write clock stopped, FIFO idle");
      for (int round = 0; round < 16; round++) begin
        stopped_round(MODE_IDLE, round);
        expect_restart($sformatf("idle round %0d", round));
      end

      // Reset the read side with the write clock stopped inside a write reset
      $display("afifo_stopped_clock: read resets with the write clock stopped in a write reset");
      for (int round = 0; round < 16; round++) begin
        stopped_round(MODE_WRITE_RESET, round);
        expect_restart($sformatf("write reset round %0d", round));
      end

      // Mix both with random lateness on every bit of both words and jitter on the write clock
      $display("afifo_stopped_clock: random lateness on both words");
      write_jitter = 0.4;
      set_late(0, 0, 50);
      set_late(1, 0, 50);
      for (int round = 0; round < 32; round++) begin
        stopped_round(rng.range(MODE_IDLE, MODE_WRITE_RESET), round);
        expect_restart($sformatf("random round %0d", round));
      end
      set_late(0, 0);
      set_late(1, 0);

      $display("afifo_stopped_clock: %0d stops, %0d samples delivered, highest level %0d", stops, delivered,
               max_level);
      finish("afifo_stopped_clock");
    end
  end
end
