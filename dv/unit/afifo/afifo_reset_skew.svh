// Resets and flushes with synchronizer bits captured one edge late

if (1) begin : afifo_reset_skew
  bit selected = kg_tb_test_pkg::picked("afifo_reset_skew");

  localparam longint READ_ALL = (longint'(1) << READ_WORD_W) - 1;
  localparam longint GRAY_ALL = ((longint'(1) << LEVEL_W) - 1) << GRAY_LSB;
  localparam longint WRITE_FLAGS = (longint'(1) << WRITE_REQUEST) | (longint'(1) << WRITE_FLUSHING);

  longint events;

  // Check that samples flow again after a flush
  task automatic expect_flow(input string what);
    longint start_count;
    start_count = delivered;
    settle(3 * RESTART_BOUND);
    check(pop_rule == POP_HOLD || delivered > start_count, $sformatf("no sample delivered after %s", what));
    events++;
  endtask

  // Check that no overflow was counted while the FIFO was drained
  task automatic expect_no_overflow(input longint start_count, input string what);
    check(overflows == start_count, $sformatf("%0d overflows counted in %s", overflows - start_count, what));
  endtask

  initial begin
    if (selected) begin
      longint overflows_before;
      start();
      settle(2 * RESTART_BOUND);

      // Reset the write side at every pointer value while the FIFO is empty, with the request late
      $display("afifo_reset_skew: write resets on an empty FIFO, request late");
      overflows_before = overflows;
      set_late(0, longint'(1) << READ_REQUEST);
      for (int pointer = 0; pointer < 2 * DEPTH; pointer++) begin
        reset_write_at(pointer, 1);
        expect_flow($sformatf("a one-cycle write reset at pointer %0d", pointer));
        reset_write_at(pointer, 2 + rng.range(0, 4));
        expect_flow($sformatf("a longer write reset at pointer %0d", pointer));
      end

      // Hold one bit of the read word on time and the others late, at pointer 6
      $display("afifo_reset_skew: write resets at pointer 6, one bit on time");
      for (int bit_index = 0; bit_index < READ_WORD_W; bit_index++) begin
        set_late(0, READ_ALL & ~(longint'(1) << bit_index));
        reset_write_at(6, 1);
        expect_flow($sformatf("a write reset with bit %0d on time", bit_index));
      end
      expect_no_overflow(overflows_before, "write resets on an empty FIFO");

      // Reset the write side in mid-traffic, at the slot timer's rate and while full
      $display("afifo_reset_skew: write resets in mid-traffic");
      for (int round = 0; round < 24; round++) begin
        set_late(0, rng.chance(0.5) ? longint'(1) << READ_REQUEST : longint'(rng.next32()) & READ_ALL);
        pop_rule = round % 3 == 2 ? POP_HOLD : POP_SLOT;
        settle(rng.range(0, 2 * DEPTH));
        repeat (rng.range(0, CYCLES_PER_SAMPLE - 1)) @(posedge rd_clk);
        #1;
        reset_write(rng.chance(0.5) ? 1 : rng.range(2, 6));
        expect_flow($sformatf("a write reset in round %0d", round));
        pop_rule = POP_DRAIN;
        settle(2 * DEPTH);
      end
      set_late(0, 0);

      // Reset the read side with its pointer clear seen before its request and flush flag
      $display("afifo_reset_skew: read resets, request and flush flag late");
      overflows_before = overflows;
      set_late(1, WRITE_FLAGS);
      for (int pointer = 0; pointer < 2 * DEPTH; pointer++) begin
        read_event_at(pointer, rng.range(0, CYCLES_PER_SAMPLE - 1), 1'b1,
                      pointer % 2 == 0 ? 1 : rng.range(2, 3 * CYCLES_PER_SAMPLE));
        expect_flow($sformatf("a read reset at pointer %0d", pointer));
      end
      for (int bit_index = 0; bit_index < READ_WORD_W; bit_index++) begin
        set_late(1, READ_ALL & ~(longint'(1) << bit_index));
        read_event_at(6, rng.range(0, CYCLES_PER_SAMPLE - 1), 1'b1, 1);
        expect_flow($sformatf("a read reset with bit %0d on time", bit_index));
        read_event_at(6, rng.range(0, CYCLES_PER_SAMPLE - 1), 1'b0, 1);
        expect_flow($sformatf("a read flush with bit %0d on time", bit_index));
      end

      // Capture the flush flag one write edge after the request, from every read edge of a sample period,
      // and the write pointer's clear after the write side's acknowledgment
      $display("afifo_reset_skew: read resets and flushes, flush flag late and request on time");
      set_late(0, GRAY_ALL);
      set_late(1, longint'(1) << WRITE_FLUSHING);
      for (int offset = 0; offset < 2 * CYCLES_PER_SAMPLE; offset++) begin
        read_event_at(offset % DEPTH, offset % CYCLES_PER_SAMPLE, offset < CYCLES_PER_SAMPLE, 1 + offset % 3);
        expect_flow($sformatf("a read %s %0d cycles after a write edge", offset < CYCLES_PER_SAMPLE ? "reset" : "flush",
                              offset % CYCLES_PER_SAMPLE));
      end
      expect_no_overflow(overflows_before, "read resets on a drained FIFO");
      set_late(0, 0);

      // Reset the read side while the FIFO is full
      $display("afifo_reset_skew: read resets on a full FIFO");
      set_late(1, WRITE_FLAGS);
      for (int round = 0; round < 8; round++) begin
        pop_rule = POP_HOLD;
        settle(DEPTH + 2 + round);
        #1;
        overflows_before = overflows;
        reset_read(round % 2 == 0 ? 1 : rng.range(2, 3 * CYCLES_PER_SAMPLE));
        pop_rule = POP_DRAIN;
        expect_flow($sformatf("a read reset on a full FIFO in round %0d", round));
      end
      set_late(1, 0);

      // Mix every kind of reset and flush with random lateness on every bit of both words
      $display("afifo_reset_skew: random lateness on both words");
      write_jitter = 0.4;
      gap_percent = 10.0;
      set_late(0, 0, 50);
      set_late(1, 0, 50);
      for (int round = 0; round < 300; round++) begin
        int choice;
        bit both;
        int write_cycles;
        int read_cycles;
        pop_rule = rng.range(0, 9) < 7 ? POP_DRAIN : rng.range(POP_SLOT, POP_HOLD);
        settle(rng.range(0, 2 * DEPTH));
        repeat (rng.range(0, CYCLES_PER_SAMPLE - 1)) @(posedge rd_clk);
        #1;
        choice = rng.range(0, 2);
        both = rng.chance(0.2);
        write_cycles = rng.chance(0.5) ? 1 : rng.range(2, 6);
        read_cycles = rng.chance(0.5) ? 1 : rng.range(1, 2 * CYCLES_PER_SAMPLE);
        fork
          begin
            if (choice == 0 || both) reset_write(write_cycles);
          end
          begin
            if (choice == 1) reset_read(read_cycles);
            else if (choice == 2) flush_read(read_cycles);
          end
        join
        if (pop_rule == POP_HOLD && rng.chance(0.5)) pop_rule = POP_DRAIN;
        expect_flow($sformatf("random round %0d", round));
      end
      set_late(0, 0);
      set_late(1, 0);

      $display("afifo_reset_skew: %0d resets and flushes, %0d samples delivered, highest level %0d", events,
               delivered, max_level);
      $display("afifo_reset_skew: %0d read word and %0d write word edges with a late bit that changed",
               u_fifo.u_sync_to_read.u_skew.late_edges, u_fifo.u_sync_to_write.u_skew.late_edges);
      check(u_fifo.u_sync_to_read.u_skew.late_edges > 0 && u_fifo.u_sync_to_write.u_skew.late_edges > 0,
            "no late bit ever changed a capture");
      finish("afifo_reset_skew");
    end
  end
end
