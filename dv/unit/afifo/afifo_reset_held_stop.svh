// Write clock stopped in a held write reset

if (1) begin : afifo_reset_held_stop
  bit selected = kg_tb_test_pkg::picked("afifo_reset_held_stop");

  // Core cycles the write clock stays stopped, well past the read settling time
  localparam int STOP_CYCLES = 200;

  // Most write edges that both resets are held for before the read reset's release
  localparam int HELD_EDGES = 8;

  // Write edges in reset after the read reset's release, each taken with both releases
  localparam int EDGES_MAX = 3;
  localparam int PLAN_SIZE = 2 * EDGES_MAX;

  localparam int MODE_POWER_UP = 0;
  localparam int MODE_BOTH_HELD = 1;
  localparam int MODE_WRITE_FIRST = 2;
  localparam int MODE_READ_FIRST = 3;

  longint stops;
  bit     watching;
  longint idle_edges;
  int     plan         [$];
  int     edges_taken  [1:EDGES_MAX][2];

  function automatic string mode_name(input int mode);
    case (mode)
      MODE_POWER_UP: return "power-up";
      MODE_BOTH_HELD: return "both-held";
      MODE_WRITE_FIRST: return "write-first";
      default: return "read-first";
    endcase
  endfunction

  // Count read edges out of reset at which the read side is out of its handshake during a watch
  always @(posedge rd_clk) begin
    if (watching && rd_rst_n && !rd_busy) idle_edges++;
  end

  // Draw the next edge count and release, every pair once in each run of the plan
  task automatic next_plan(output int count, output bit release_stopped);
    int pick;
    if (plan.size() == 0) begin
      for (int k = 0; k < PLAN_SIZE; k++) plan.push_back(k);
      for (int k = PLAN_SIZE - 1; k > 0; k--) begin
        int other;
        int swap;
        other = rng.range(0, k);
        swap = plan[k];
        plan[k] = plan[other];
        plan[other] = swap;
      end
    end
    pick = plan.pop_front();
    count = 1 + pick % EDGES_MAX;
    release_stopped = pick >= EDGES_MAX;
  endtask

  // Start both clocks with both resets held, as at power-up
  task automatic power_up();
    write_phase = rng.uniform();
    write_jitter = 0.0;
    write_stopped = 1'b0;
    write_restart = 0.0;
    gap_percent = 0.0;
    pop_rule = POP_DRAIN;
    spacing = CYCLES_PER_SAMPLE;
    last_index = -1;
    wr_rst_n = 1'b0;
    wr_valid = 1'b1;
    wr_data = '0;
    rd_rst_n = 1'b0;
    rd_flush = 1'b0;
    clocks_started = 1'b1;
    repeat (rng.range(1, HELD_EDGES)) @(posedge wr_clk);
  endtask

  // Release the read reset with the write reset held, let the write clock rise one to three times
  // in reset, then stop it. The write reset is released while the clock is stopped or after the restart.
  task automatic held_stop_round(input int mode, input int round);
    int     count;
    bit     release_stopped;
    longint edges_at_release;
    string  what;

    next_plan(count, release_stopped);
    edges_taken[count][release_stopped]++;
    what = $sformatf("%s round %0d, %0d edges, released %s", mode_name(mode), round, count,
                     release_stopped ? "while stopped" : "after the restart");

    // Start from power-up, or from traffic at a random level
    if (mode == MODE_POWER_UP) begin
      power_up();
    end else begin
      pop_rule = rng.chance(0.5) ? POP_DRAIN : POP_HOLD;
      settle(rng.range(DEPTH, 2 * DEPTH));
    end

    // Hold the write reset over the read reset's release
    case (mode)
      MODE_BOTH_HELD: begin
        @(posedge wr_clk);
        wr_rst_n <= 1'b0;
        @(posedge rd_clk);
        rd_rst_n <= 1'b0;
        repeat (rng.range(1, HELD_EDGES)) @(posedge wr_clk);
      end
      MODE_WRITE_FIRST: begin
        @(posedge wr_clk);
        wr_rst_n <= 1'b0;
        repeat (rng.range(0, 2)) @(posedge wr_clk);
        repeat (rng.range(0, CYCLES_PER_SAMPLE - 1)) @(posedge rd_clk);
        @(posedge rd_clk);
        rd_rst_n <= 1'b0;
        repeat (rng.chance(0.5) ? 0 : rng.range(1, 3 * CYCLES_PER_SAMPLE)) @(posedge rd_clk);
      end
      MODE_READ_FIRST: begin
        @(posedge rd_clk);
        rd_rst_n <= 1'b0;
        @(posedge wr_clk);
        wr_rst_n <= 1'b0;
        repeat (rng.range(1, HELD_EDGES)) @(posedge wr_clk);
      end
      default: ;
    endcase
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    pop_rule = POP_DRAIN;
    edges_at_release = write_edges;
    idle_edges = 0;
    watching = 1'b1;

    // Let the write clock rise in reset, then stop it
    repeat (count - 1) @(posedge wr_clk);
    stop_write_clock();
    check(write_edges - edges_at_release == count,
          $sformatf("%0d write edges after the read reset's release in %s", write_edges - edges_at_release, what));

    // Hold the stop, releasing the write reset in some rounds
    repeat (STOP_CYCLES + rng.range(0, 2 * CYCLES_PER_SAMPLE)) @(posedge rd_clk);
    if (release_stopped) wr_rst_n = 1'b1;
    repeat (rng.range(0, 2 * CYCLES_PER_SAMPLE)) @(posedge rd_clk);
    #1;

    // Check that the stop held and that the read side stayed in its handshake
    watching = 1'b0;
    check(write_edges - edges_at_release == count,
          $sformatf("%0d write edges in the stop of %s", write_edges - edges_at_release - count, what));
    check(idle_edges == 0, $sformatf("read side out of its handshake for %0d edges in %s", idle_edges, what));

    // Restart the clock, and release the write reset after it in the other rounds
    restart_write_clock();
    if (!release_stopped) begin
      repeat (rng.range(0, 3)) @(posedge wr_clk);
      wr_rst_n <= 1'b1;
    end
    stops++;
    expect_restart(what);
  endtask

  // Run each mode through whole runs of the plan
  task automatic run_rounds(input int mode, input int rounds);
    plan.delete();
    for (int round = 0; round < rounds; round++) held_stop_round(mode, round);
  endtask

  initial begin
    if (selected) begin
      wait (rng != null);

      // Stop the write clock in its reset at power-up
      $display("afifo_reset_held_stop: power-up with the write reset held");
      held_stop_round(MODE_POWER_UP, 0);

      $display("afifo_reset_held_stop: both resets held with both clocks running");
      run_rounds(MODE_BOTH_HELD, 2 * PLAN_SIZE);

      $display("afifo_reset_held_stop: write reset in traffic, then a read reset");
      run_rounds(MODE_WRITE_FIRST, 2 * PLAN_SIZE);

      $display("afifo_reset_held_stop: read reset, then a write reset inside it");
      run_rounds(MODE_READ_FIRST, 2 * PLAN_SIZE);

      // Mix the modes with random lateness on every bit of both words and jitter on the write clock
      $display("afifo_reset_held_stop: random lateness on both words");
      write_jitter = 0.4;
      set_late(0, 0, 50);
      set_late(1, 0, 50);
      plan.delete();
      for (int round = 0; round < 6 * PLAN_SIZE; round++) begin
        held_stop_round(rng.range(MODE_BOTH_HELD, MODE_READ_FIRST), round);
      end
      set_late(0, 0);
      set_late(1, 0);

      // Check that every edge count was taken with both releases
      for (int count = 1; count <= EDGES_MAX; count++) begin
        $display("afifo_reset_held_stop: %0d edges in reset, %0d rounds released while stopped, %0d after the restart",
                 count, edges_taken[count][1], edges_taken[count][0]);
        check(edges_taken[count][0] > 0 && edges_taken[count][1] > 0,
              $sformatf("%0d edges in reset not taken with both releases", count));
      end
      $display("afifo_reset_held_stop: %0d stops, %0d samples delivered, highest level %0d", stops, delivered,
               max_level);
      finish("afifo_reset_held_stop");
    end
  end
end
