// One-cycle resets in the tail of a flush handshake

if (1) begin : fe_reset_tail
  bit selected = kg_tb_test_pkg::picked("fe_reset_tail");

  localparam int CORE = -1;
  localparam int TAIL_SAMPLES = 4;
  localparam int TAIL_HANDSHAKE_BOUND = 12;

  typedef struct {
    int first;
    int watch;
    int second;
  } pairing_t;

  int rounds;

  // Reset the core or one antenna for one cycle of its clock
  task automatic pulse_reset(input int domain);
    if (domain == CORE) reset_core(1);
    else reset_antenna(domain, 1);
  endtask

  function automatic string domain_name(input int domain);
    return domain == CORE ? "core" : $sformatf("antenna %0d", domain);
  endfunction

  // Count core cycles from a sample clock edge to the end of the watched FIFO handshake
  // The edge is of the first reset's antenna, or of the watched antenna for a core reset.
  task automatic handshake_end(input pairing_t pairing, output int cycles);
    int origin;
    origin = pairing.first == CORE ? pairing.watch : pairing.first;
    @(posedge ant_clk[origin]);
    fork
      pulse_reset(pairing.first);
    join_none
    cycles = 0;
    while (!dut.fifo_busy[pairing.watch]) begin
      @(posedge clk);
      cycles++;
    end
    while (dut.fifo_busy[pairing.watch]) begin
      @(posedge clk);
      cycles++;
    end
    wait fork;
  endtask

  // Start a handshake, then reset the second domain the given number of core cycles later
  // A delay that ends inside the first reset is skipped, since the two would merge into one.
  task automatic reset_pair(input pairing_t pairing, input int delay, output bit done);
    int origin;
    bit first_released;
    origin = pairing.first == CORE ? pairing.watch : pairing.first;
    first_released = 1'b0;
    @(posedge ant_clk[origin]);
    fork
      begin
        pulse_reset(pairing.first);
        first_released = 1'b1;
      end
    join_none
    repeat (delay) @(posedge clk);
    done = first_released;
    if (done) begin
      pulse_reset(pairing.second);
      rounds++;
    end
    wait fork;
  endtask

  // Check that every antenna delivers its own fresh samples again
  task automatic check_recovered(input pairing_t pairing, input int delay);
    wait_slots(100);
    for (int a = 0; a < NA; a++) begin
      check(track_next[a] > 0, $sformatf("antenna %0d not delivering after %s then %s at cycle %0d", a,
                                         domain_name(pairing.first), domain_name(pairing.second), delay));
    end
    check(time_status.running, "time is not running after the resets");
  endtask

  initial if (selected) begin
    pairing_t pairings[$];
    #1;
    model_enable = 1'b1;
    handshake_bound = TAIL_HANDSHAKE_BOUND;
    $display("fe_reset_tail: start");
    start();
    wait_slots(300);

    // Pair each reset with one of the same or the other side of the FIFO
    pairings.push_back('{first: CORE, watch: 0, second: CORE});
    pairings.push_back('{first: CORE, watch: 0, second: 0});
    pairings.push_back('{first: 0, watch: 0, second: CORE});
    pairings.push_back('{first: 0, watch: 0, second: 0});
    if (NA > 1) begin
      pairings.push_back('{first: 1, watch: 1, second: CORE});
      pairings.push_back('{first: 1, watch: 1, second: 1});
      pairings.push_back('{first: 1, watch: 1, second: 0});
    end

    foreach (pairings[p]) begin
      int length;
      int step;
      int last;
      handshake_end(pairings[p], length);
      wait_slots(100);
      $display("fe_reset_tail: %s handshake of antenna %0d ends %0d core cycles after its clock edge, then %s",
               domain_name(pairings[p].first), pairings[p].watch, length, domain_name(pairings[p].second));

      // Sweep the second reset over the last sample cycles of the handshake
      // An antenna reset waits for the next edge of its clock, so it stops a sample cycle early.
      step = pairings[p].second == CORE ? 1 : CYCLES_PER_SAMPLE;
      last = pairings[p].second == CORE ? length - 1 : length - CYCLES_PER_SAMPLE;
      for (int delay = length - TAIL_SAMPLES * CYCLES_PER_SAMPLE; delay <= last; delay += step) begin
        bit done;
        if (delay < 1) continue;
        reset_pair(pairings[p], delay, done);
        if (done) check_recovered(pairings[p], delay);
      end
    end

    for (int a = 0; a < NA; a++) begin
      check(fe_status[a].overflow_count == '0, $sformatf("antenna %0d: overflow counted after resets", a));
    end
    for (int a = 0; a < NA; a++) begin
      $display("fe_reset_tail: antenna %0d first sample at most %0d sample cycles after a reset", a, slowest_start[a]);
    end
    $display("fe_reset_tail: %0d reset pairs, %0d slots", rounds, slots.size());
    finish("fe_reset_tail");
  end
end
