// Dump order with every channel dumping on one sample

if (1) begin : lane_dump_order
  bit selected = kg_tb_test_pkg::picked("lane_dump_order");

  localparam longint MS_SAMPLES = 8 * CHIPS_PER_MS;

  initial if (selected) begin
    lane_cmd_t start;
    longint apply;
    longint first_dump;
    int rounds;

    watchdog_limit = 3_000_000;
    start_harness();

    // Start every channel with one code state, lane by lane in turn
    apply = current_sample + (CHANNELS_PER_LANE * 400 + 1000) / CYCLES_PER_SAMPLE;
    for (int k = 0; k < CHANNELS_PER_LANE; k++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        start = start_payload(
            1021,
            32'h4000_0000,
            1799,
            $urandom_range(
                2_000_000
            ) - 1_000_000,
            MAX_CODE_RATE,
            (l + k) % NUM_ANTENNAS,
            1'b1
        );
        send_cmd(l * 8 + k, l + k, apply, start);
      end
    end
    first_dump = apply + 14;
    $display("%0d channels start at %0d, all dump at %0d", CHANNELS, apply, first_dump + 1);

    // Stall the taker across the common dump
    ready_hold_low = 1;
    wait_sample(first_dump + 40);
    check(dump_events.valid, "no dump event waiting during the stall");
    check(expected_dumps.size() == CHANNELS, $sformatf(
          "model expects %0d dumps during the stall, not %0d", expected_dumps.size(), CHANNELS));
    ready_hold_low = 0;
    ready_percent  = 40;
    $display("stall released at sample %0d", current_sample);

    // Let several common dumps pass under random backpressure
    for (rounds = 0; rounds < 3; rounds++) begin
      wait_sample(first_dump + (rounds + 1) * MS_SAMPLES + 20);
      $display("round %0d done, %0d dumps compared", rounds, dumps_compared);
    end
    repeat (600) @(posedge clk);
    check(dumps_compared == 4 * CHANNELS, $sformatf("%0d dumps compared, expected %0d", dumps_compared, 4 * CHANNELS));
    finish_harness("lane_dump_order");
  end
end
