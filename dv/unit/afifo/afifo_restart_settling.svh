// Write clock restarts inside the read settling time

if (1) begin : afifo_restart_settling
  bit selected = kg_tb_test_pkg::picked("afifo_restart_settling");

  // Read edges from the last cycle of a read reset to the end of the read settling time
  localparam int SETTLE_EDGES = 4 * RD_EDGES_MAX;

  // Core cycles kept clear of the end of the settling time on either side of a write edge
  localparam int EDGE_MARGIN = 2;

  localparam int MODE_IDLE = 0;
  localparam int MODE_WRITE_RESET = 1;

  // Release the write reset while the clock is stopped
  localparam int RELEASE_STOPPED = 0;

  longint read_edges;
  bit     busy_watch;
  longint busy_misses;
  longint rounds;
  longint short_leads;
  longint stops_before_reset;
  int     edges_taken[2][1:3];

  always @(posedge rd_clk) read_edges++;

  // Count read edges that find the read side out of its handshake while it must wait
  always @(posedge rd_clk) begin
    if (busy_watch && !rd_busy) busy_misses++;
  end

  // Reset the read side with the write clock stopped, and restart the clock so that a chosen number
  // of write edges falls before the read side's settling time runs out
  task automatic restart_round(input int mode, input int count, input bit short_lead, input int release_edges,
                               input int round);
    int     read_cycles;
    int     gap;
    int     restart_cycle;
    longint stop_write_edge;
    longint stop_read_edge;
    longint release_write_edge;
    longint lead;
    longint settle_count;
    longint start_count;
    string  name;

    if (mode == MODE_IDLE) name = $sformatf("idle round %0d", round);
    else name = $sformatf("write reset round %0d", round);
    pop_rule = rng.chance(0.5) ? POP_DRAIN : POP_HOLD;
    settle(rng.range(DEPTH, 2 * DEPTH));

    // Stop the clock on an idle FIFO, or after one to three write edges in reset
    if (mode == MODE_IDLE) begin
      check(!rd_busy, $sformatf("read side busy before the stop in %s", name));
    end else begin
      @(posedge wr_clk);
      wr_rst_n <= 1'b0;
      repeat (rng.range(0, 2)) @(posedge wr_clk);
    end
    @(posedge wr_clk);
    write_stopped = 1'b1;
    #1;
    stop_write_edge = write_edges;
    stop_read_edge  = read_edges;

    // Reset the read side a short or a long time after the stop
    read_cycles = rng.chance(0.5) ? 1 : rng.range(2, 4);
    if (short_lead) gap = rng.range(0, RD_EDGES_MAX - read_cycles - 2);
    else gap = rng.range(RD_EDGES_MAX, 4 * CYCLES_PER_SAMPLE);
    repeat (gap) @(posedge rd_clk);
    if (mode == MODE_WRITE_RESET && release_edges == RELEASE_STOPPED && rng.chance(0.5)) wr_rst_n = 1'b1;
    reset_read(read_cycles);
    pop_rule = POP_DRAIN;
    #1;
    release_write_edge = write_edges;
    lead = read_edges - stop_read_edge;
    if (lead < RD_EDGES_MAX) short_leads++;
    busy_misses = 0;
    busy_watch = 1'b1;

    // Place the restart so that the chosen count of write edges falls inside the settling time
    restart_cycle = rng.range(SETTLE_EDGES - count * CYCLES_PER_SAMPLE + EDGE_MARGIN,
                              SETTLE_EDGES - (count - 1) * CYCLES_PER_SAMPLE - EDGE_MARGIN - 1);
    fork
      begin
        repeat (SETTLE_EDGES) @(posedge rd_clk);
        #1;
        settle_count = write_edges - release_write_edge;
      end
      begin
        repeat (restart_cycle) @(posedge rd_clk);
        #(rng.uniform() * CORE_PERIOD);
        if (mode == MODE_WRITE_RESET && release_edges == RELEASE_STOPPED) wr_rst_n = 1'b1;
        check(write_edges == stop_write_edge,
              $sformatf("%0d write edges in the stop of %s", write_edges - stop_write_edge, name));
        write_stopped = 1'b0;

        // Release a held write reset after one or two write edges of the restart
        for (int edge_index = 1; edge_index <= 2; edge_index++) begin
          @(posedge wr_clk);
          if (mode == MODE_WRITE_RESET && edge_index == release_edges) wr_rst_n <= 1'b1;
        end
        busy_watch = 1'b0;
      end
    join

    // Check the edge count, and that the read side waited for the write side
    check(settle_count == count,
          $sformatf("%0d write edges inside the settling time of %s, %0d planned", settle_count, name, count));
    if (settle_count >= 1 && settle_count <= 3) edges_taken[mode][settle_count]++;
    check(busy_misses == 0,
          $sformatf("read side out of its handshake at %0d read edges before the write side could answer in %s",
                    busy_misses, name));
    if (mode == MODE_WRITE_RESET && release_edges == RELEASE_STOPPED) stops_before_reset++;
    rounds++;

    // Check that samples flow again
    start_count = delivered;
    settle(3 * RESTART_BOUND);
    check(delivered > start_count, $sformatf("no sample delivered after %s", name));
    $display("afifo_restart_settling: %s, %0d write edges in settling, stop %0d read edges before release, %0d samples",
             name, settle_count, lead, delivered - start_count);
  endtask

  // Check that every edge count was taken in a mode
  task automatic expect_counts(input int mode, input string what);
    for (int count = 1; count <= 3; count++) begin
      check(edges_taken[mode][count] > 0,
            $sformatf("%s never restarted with %0d write edges in settling", what, count));
    end
  endtask

  initial begin
    if (selected) begin
      start();
      settle(2 * RESTART_BOUND);

      // Restart on an idle FIFO, each count with a short and a long lead
      $display("afifo_restart_settling: restarts on an idle FIFO");
      for (int round = 0; round < 12; round++) begin
        restart_round(MODE_IDLE, 1 + round % 3, (round / 3) % 2 == 0, 0, round);
      end
      expect_counts(MODE_IDLE, "idle FIFO");

      // Restart in a held write reset, each count with every release
      $display("afifo_restart_settling: restarts in a write reset");
      for (int round = 0; round < 18; round++) begin
        restart_round(MODE_WRITE_RESET, 1 + round % 3, rng.chance(0.5), (round / 3) % 3, round);
      end
      expect_counts(MODE_WRITE_RESET, "write reset");
      check(short_leads > 0,
            $sformatf("no stop began fewer than %0d read edges before a read reset's end", RD_EDGES_MAX));

      // Mix both with random lateness on every bit of both words and jitter on the write clock
      $display("afifo_restart_settling: random lateness on both words");
      write_jitter = 0.4;
      set_late(0, 0, 50);
      set_late(1, 0, 50);
      for (int round = 0; round < 36; round++) begin
        restart_round(rng.range(MODE_IDLE, MODE_WRITE_RESET), rng.range(1, 3), rng.chance(0.5), rng.range(0, 2),
                      round);
      end
      set_late(0, 0);
      set_late(1, 0);

      $display("afifo_restart_settling: %0d restarts, %0d with the stop less than %0d read edges before the release",
               rounds, short_leads, RD_EDGES_MAX);
      $display("afifo_restart_settling: %0d write resets released while stopped", stops_before_reset);
      $display("afifo_restart_settling: %0d samples delivered, highest level %0d", delivered, max_level);
      $display("afifo_restart_settling: %0d read word and %0d write word edges with a late bit that changed",
               u_fifo.u_sync_to_read.u_skew.late_edges, u_fifo.u_sync_to_write.u_skew.late_edges);
      check(u_fifo.u_sync_to_read.u_skew.late_edges > 0, "no late bit of the read word ever changed a capture");
      finish("afifo_restart_settling");
    end
  end
end
