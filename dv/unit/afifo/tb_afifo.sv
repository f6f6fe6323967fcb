// Asynchronous FIFO testbench

module tb_afifo;
  import kg_build_pkg::*;

  // Bookkeeping mixes int, longint and real counts, and monitors keep their order within an edge
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  `include "kg_tb_random.svh"

  // Each sample carries its index as data, so a stale one is known by its value
  localparam int WIDTH = 32;
  localparam int DEPTH = 8;
  localparam int RD_EDGES_MIN = CYCLES_PER_SAMPLE - CYCLES_PER_SAMPLE / 4;
  localparam int RD_EDGES_MAX = CYCLES_PER_SAMPLE + CYCLES_PER_SAMPLE / 4;
  localparam int LEVEL_W = $clog2(DEPTH) + 1;
  localparam real CORE_PERIOD = 3056.0;
  localparam real SAMPLE_PERIOD = CORE_PERIOD * CYCLES_PER_SAMPLE;

  // Core cycles from the write edge that samples a reset to its request seen by the read side
  localparam int REQUEST_CYCLES = 3;

  // Sample cycles from a reset's release to the first sample accepted
  localparam int RESTART_BOUND = 12;

  // Bit places in the two synchronizer words
  localparam int READ_WORD_W = LEVEL_W + 3;
  localparam int READ_TOGGLE = 0;
  localparam int READ_ACKNOWLEDGE = 1;
  localparam int READ_REQUEST = 2;
  localparam int WRITE_ACKNOWLEDGE = 0;
  localparam int WRITE_REQUEST = 1;
  localparam int WRITE_FLUSHING = 2;
  localparam int GRAY_LSB = 3;

  localparam int POP_DRAIN = 0;
  localparam int POP_SLOT = 1;
  localparam int POP_HOLD = 2;

  logic               wr_clk;
  logic               wr_rst_n;
  logic               wr_valid;
  logic [  WIDTH-1:0] wr_data;
  logic               rd_clk;
  logic               rd_rst_n;
  logic               rd_flush;
  logic               rd_pop;
  logic [  WIDTH-1:0] rd_data;
  logic [LEVEL_W-1:0] rd_level;
  logic               rd_busy;
  logic               rd_peer_flush;
  logic               rd_overflow;

  kg_async_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .RD_EDGES_MIN(RD_EDGES_MIN),
      .RD_EDGES_MAX(RD_EDGES_MAX)
  ) u_fifo (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_flush     (rd_flush),
      .rd_pop       (rd_pop),
      .rd_data      (rd_data),
      .rd_level     (rd_level),
      .rd_busy      (rd_busy),
      .rd_peer_flush(rd_peer_flush),
      .rd_overflow  (rd_overflow)
  );

  // Bookkeeping
  kg_tb_random rng;
  int          passed;
  int          failed;
  bit          clocks_started;
  real         write_phase;
  real         write_jitter;
  bit          write_stopped;
  real         write_restart;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  task automatic finish(input string name);
    $display("%s: %0d passed, %0d failed", name, passed, failed);
    $finish;
  endtask

  initial begin
    string seed_name;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    rng = new(kg_seed_from_name(seed_name));
    $display("seed %s, build %s, %0d core cycles per sample", seed_name, BUILD_NAME, CYCLES_PER_SAMPLE);
  end

  // Core clock, and the sample clock at the locked ratio with an offset and a little jitter
  initial begin
    rd_clk = 1'b0;
    wait (clocks_started);
    forever #(CORE_PERIOD / 2) rd_clk = ~rd_clk;
  end

  initial begin
    real next_edge;
    wr_clk = 1'b0;
    wait (clocks_started);
    next_edge = $realtime + write_phase * SAMPLE_PERIOD;
    forever begin
      #(next_edge + (rng.uniform() - 0.5) * 2.0 * write_jitter * CORE_PERIOD - $realtime);

      // Hold the clock low while it is stopped, and restart it where it is released
      if (write_stopped) begin
        wait (!write_stopped);
        next_edge = $realtime;
        write_restart = $realtime;
      end
      wr_clk = 1'b1;
      #(SAMPLE_PERIOD / 2.0);
      wr_clk = 1'b0;
      next_edge += SAMPLE_PERIOD;
    end
  end

  // Samples offered at each write edge, with whether they could be taken
  real    taken_time [$];
  bit     taken_valid[$];
  bit     taken_reset[$];
  real    gap_percent;

  always @(posedge wr_clk) begin
    taken_time.push_back($realtime);
    taken_valid.push_back(wr_valid);
    taken_reset.push_back(!wr_rst_n);
    wr_data  <= WIDTH'(taken_time.size());
    wr_valid <= gap_percent == 0.0 || !rng.chance(gap_percent / 100.0);
  end

  // Flushes seen from the read side
  // A pop after a flush's start may deliver only samples taken after its floor. A write reset
  // starts REQUEST_CYCLES core cycles after its first edge, and its floor is its last edge.
  typedef struct {
    real start;
    real floor;
    bit  bounded;
    bit  first_seen;
    string what;
  } flush_t;

  flush_t flushes[$];
  real    write_reset_first;
  bit     write_reset_open;
  real    read_reset_first;
  bit     read_reset_open;

  function automatic void open_flush(input real start, input real floor, input bit bounded, input string what);
    flush_t flush;
    flush.start = start;
    flush.floor = floor;
    flush.bounded = bounded;
    flush.first_seen = 1'b0;
    flush.what = what;
    flushes.push_back(flush);
    drop_credit = 0;
  endfunction

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      if (!write_reset_open) begin
        write_reset_first = $realtime;
        write_reset_open = 1'b1;
        open_flush($realtime + REQUEST_CYCLES * CORE_PERIOD, $realtime, 1'b1, "write reset");
      end
      for (int index = flushes.size() - 1; index >= 0; index--) begin
        if (flushes[index].what == "write reset") begin
          flushes[index].floor = $realtime;
          break;
        end
      end
    end else begin
      write_reset_open = 1'b0;
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      if (!read_reset_open) begin
        read_reset_open = 1'b1;
        open_flush($realtime, $realtime, 1'b1, "read reset");
      end
      flushes[$].floor = $realtime;
    end else begin
      read_reset_open = 1'b0;
      if (rd_flush) open_flush($realtime, $realtime, 1'b0, "read flush");
    end
  end

  // Pop by the chosen rule, the slot timer's one included
  int  pop_rule;
  int  spacing;
  longint delivered;
  longint last_index;
  longint overflows;
  longint drop_credit;
  int  max_level;

  assign rd_pop = rd_rst_n && !rd_busy && rd_level != '0 &&
      (pop_rule == POP_DRAIN || (pop_rule == POP_SLOT && spacing >= CYCLES_PER_SAMPLE));

  always @(posedge rd_clk) begin
    if (rd_pop) spacing <= 1;
    else if (spacing < CYCLES_PER_SAMPLE) spacing <= spacing + 1;
  end

  // Check each read edge against the samples offered
  always @(posedge rd_clk) begin
    if (rd_rst_n && clocks_started) begin
      if (rd_level > max_level) max_level = rd_level;
      if (rd_level > LEVEL_W'(DEPTH)) begin
        check(1'b0, $sformatf("read level %0d above the depth %0d", rd_level, DEPTH));
      end
      if (rd_busy && rd_level != '0) check(1'b0, $sformatf("read level %0d while busy", rd_level));
      if (rd_overflow) begin
        overflows++;
        drop_credit++;
      end
      if (rd_pop) deliver(longint'(rd_data));
    end
  end

  // Find the last flush that has started, and check the sample against it and the one before
  // A write clock that was stopped through the flush starts the restart bound again at its first edge.
  function automatic void deliver(input longint sample);
    longint index;
    int     latest;
    real    bound_start;
    index = sample;
    delivered++;
    if (index < 0 || index >= taken_time.size()) begin
      check(1'b0, $sformatf("sample %0d delivered, never offered", sample));
      return;
    end
    check(taken_valid[index] && !taken_reset[index],
          $sformatf("sample %0d delivered, offered %s", index, taken_reset[index] ? "in a write reset" : "without valid"));
    latest = -1;
    for (int k = flushes.size() - 1; k >= 0; k--) begin
      if (flushes[k].start < $realtime) begin
        latest = k;
        break;
      end
    end
    if (latest >= 0) begin
      check(taken_time[index] > flushes[latest].floor,
            $sformatf("sample %0d taken at %0.0f delivered at %0.0f, after the %s that started at %0.0f", index,
                      taken_time[index], $realtime, flushes[latest].what, flushes[latest].start));
      if (!flushes[latest].first_seen) begin
        flushes[latest].first_seen = 1'b1;
        bound_start = write_restart > flushes[latest].floor ? write_restart : flushes[latest].floor;
        check(!flushes[latest].bounded || taken_time[index] <= bound_start + RESTART_BOUND * SAMPLE_PERIOD,
              $sformatf("first sample %0d after the %s taken %0.1f sample periods after it", index,
                        flushes[latest].what, (taken_time[index] - bound_start) / SAMPLE_PERIOD));
        last_index = index;
        return;
      end
    end

    // Deliver every sample taken, in order, while none is dropped
    if (last_index >= 0) begin
      longint skipped;
      skipped = 0;
      for (longint k = last_index + 1; k < index; k++) skipped += taken_valid[k];
      check(index > last_index && skipped <= drop_credit,
            $sformatf("sample %0d delivered after %0d, with %0d overflows unaccounted", index, last_index, drop_credit));
      drop_credit -= skipped;
    end
    last_index = index;
  endfunction

  // Check that the read side sees a write reset within REQUEST_CYCLES core cycles
  always @(posedge rd_clk) begin
    if (write_reset_open && rd_rst_n && $realtime > write_reset_first + REQUEST_CYCLES * CORE_PERIOD &&
        $realtime <= write_reset_first + (REQUEST_CYCLES + 1) * CORE_PERIOD) begin
      check(rd_busy, $sformatf("write reset at %0.0f not seen by the read side after %0d cycles", write_reset_first,
                               REQUEST_CYCLES));
    end
  end

  // Stimulus helpers
  // Make chosen bits of one word arrive a core period late, just short of the next edge
  task automatic set_late(input int side, input longint mask, input int percent = 0);
    if (side == 0) begin
      u_fifo.u_sync_to_read.u_skew.late_mask = READ_WORD_W'(mask);
      u_fifo.u_sync_to_read.u_skew.late_percent = percent;
      u_fifo.u_sync_to_read.u_skew.late_delay = CORE_PERIOD - 1.0;
    end else begin
      u_fifo.u_sync_to_write.u_skew.late_mask = READ_WORD_W'(mask);
      u_fifo.u_sync_to_write.u_skew.late_percent = percent;
      u_fifo.u_sync_to_write.u_skew.late_delay = CORE_PERIOD - 1.0;
    end
  endtask

  task automatic start();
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
    repeat (4) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask

  task automatic reset_write(input int cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
  endtask

  task automatic reset_read(input int cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask

  task automatic flush_read(input int cycles);
    @(posedge rd_clk);
    rd_flush <= 1'b1;
    repeat (cycles) @(posedge rd_clk);
    rd_flush <= 1'b0;
  endtask

  // Reset the write side at the edge where its pointer stands at a value
  task automatic reset_write_at(input int pointer, input int cycles);
    do begin
      @(posedge wr_clk);
      #1;
    end while (!(wr_rst_n && wr_valid && !rd_busy && u_fifo.wr_pointer == LEVEL_W'(pointer - 1)));
    reset_write(cycles);
  endtask

  // Start a read reset or flush a number of core cycles after the write edge where the pointer stands at a value
  task automatic read_event_at(input int pointer, input int offset, input bit reset, input int cycles);
    do begin
      @(posedge wr_clk);
      #1;
    end while (!(wr_rst_n && !rd_busy && u_fifo.wr_pointer == LEVEL_W'(pointer)));
    repeat (offset) @(posedge rd_clk);
    if (reset) reset_read(cycles);
    else flush_read(cycles);
  endtask

  task automatic settle(input int samples);
    repeat (samples) @(posedge wr_clk);
    #1;
  endtask

  // Count write clock edges for the stopped-clock tests
  longint write_edges;

  always @(posedge wr_clk) write_edges++;

  // Stop the write clock after its next edge
  task automatic stop_write_clock();
    @(posedge wr_clk);
    write_stopped = 1'b1;
    #1;
  endtask

  // Restart the write clock at a random point of a core cycle
  task automatic restart_write_clock();
    @(posedge rd_clk);
    #(rng.uniform() * CORE_PERIOD);
    write_stopped = 1'b0;
    @(posedge wr_clk);
  endtask

  // Check that samples flow again after a restart
  task automatic expect_restart(input string what);
    longint start_count;
    start_count = delivered;
    settle(3 * RESTART_BOUND);
    check(delivered > start_count, $sformatf("no sample delivered after %s", what));
  endtask

  `include "afifo_restart_settling.svh"
  `include "afifo_reset_skew.svh"
  `include "afifo_stopped_clock.svh"
  `include "afifo_reset_held_stop.svh"

  // Stop when +test names no test of this testbench
  initial begin
    case (kg_tb_test_pkg::test_name())
      "afifo_reset_skew", "afifo_stopped_clock", "afifo_reset_held_stop", "afifo_restart_settling":
      ;
      default: $fatal(1, "tb_afifo: no test %s here, run with +test=NAME", kg_tb_test_pkg::test_name());
    endcase
  end
endmodule
