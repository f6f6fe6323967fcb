// Event window while the queue is empty

if (1) begin : top_event_empty
  bit selected = kg_tb_test_pkg::picked("top_event_empty");

  localparam int WINDOW_WORDS = 13;
  localparam int EVENT_WAIT_CYCLES = 4000;

  int window_base;

  // Read EVENT_HEAD to EVENT_NOISE
  task automatic read_window(output logic [31:0] words[WINDOW_WORDS]);
    logic [1:0] resp;
    for (int i = 0; i < WINDOW_WORDS; i++) begin
      env.u_host.read_addr(window_base + 4 * i, words[i], resp);
      if (resp !== AXI_RESP_OKAY) env.check(1'b0, $sformatf("read of %h answered %0d", window_base + 4 * i, resp));
    end
  endtask

  function automatic string window_text(logic [31:0] words[WINDOW_WORDS]);
    string text = "";
    for (int i = 0; i < WINDOW_WORDS; i++) begin
      if (words[i] !== 32'd0) text = {text, $sformatf(" %h=%h", window_base + 4 * i, words[i])};
    end
    return (text == "") ? " all zero" : text;
  endfunction

  // Every word of the window reads zero and no event is shown
  task automatic check_empty(string when);
    logic [31:0] words[WINDOW_WORDS];
    logic [31:0] events;
    bit zero = 1'b1;
    env.read("MGR_EVENTS", events);
    read_window(words);
    foreach (words[i]) if (words[i] !== 32'd0) zero = 1'b0;
    env.check(!events[env.shift("MGR_EVENTS_VALID")] && !words[0][env.shift("EVENT_HEAD_VALID")], $sformatf(
              "%s: no event shown, MGR_EVENTS %h, EVENT_HEAD %h", when, events, words[0]));
    env.check(zero, $sformatf("%s: event window%s", when, window_text(words)));
  endtask

  task automatic set_mode(int unit, int mode);
    notch_unit(0, unit, mode);
  endtask

  // Wait for the event of a unit's new state, check it against the notch event format, and pop it
  task automatic take_event(int unit, bit notching, longint sample_before);
    logic [31:0] words[WINDOW_WORDS];
    logic [31:0] events;
    longint sample_after;
    longint n0;
    int waited = 0;
    int kind;
    int channel;
    int gen;
    bit others_zero = 1'b1;

    do begin
      env.read("MGR_EVENTS", events);
      waited += 10;
    end while (!events[env.shift("MGR_EVENTS_VALID")] && waited < EVENT_WAIT_CYCLES);
    env.read_sample(sample_after);
    env.check(events[env.shift("MGR_EVENTS_VALID")], $sformatf(
              "unit %0d %s: event within %0d cycles", unit, notching ? "notches" : "stops", waited));
    if (!events[env.shift("MGR_EVENTS_VALID")]) return;

    read_window(words);
    kind = int'(words[0] >> env.shift("EVENT_HEAD_KIND")) & 7;
    channel = int'(words[0] >> env.shift("EVENT_HEAD_CHANNEL")) & 32'h3F;
    gen = int'(words[0] >> env.shift("EVENT_HEAD_GEN")) & 32'hFF;
    n0 = longint'(words[2]) | (longint'(words[3][15:0]) << 32);
    for (int i = 4; i < WINDOW_WORDS; i++) if (words[i] !== 32'd0) others_zero = 1'b0;
    env.check(words[0][env.shift("EVENT_HEAD_VALID")] && kind == NOTCH_KIND && channel == unit && gen == int'(notching)
                && n0 >= sample_before && n0 <= sample_after, $sformatf(
              "notch event: head %h (kind %0d channel %0d gen %0d), n0 %0d in [%0d, %0d]", words[0], kind, channel,
              gen, n0, sample_before, sample_after));
    env.check(words[1] === 32'd0 && words[3][31:16] === 16'd0 && others_zero, $sformatf(
              "notch event: other words zero,%s", window_text(words)));
    env.write("EVENT_POP", 1);
  endtask

  // Change a unit's mode and take its one event
  task automatic step(int unit, int mode, string when);
    longint n;
    env.read_sample(n);
    set_mode(unit, mode);
    take_event(unit, mode != NOTCH_OFF, n);
    check_empty(when);
  endtask

  // Hold the core in reset and offer a read of EVENT_HEAD in the first cycle after it
  task automatic reset_reading_head(int reset_cycles, output logic [31:0] value, output logic [1:0] resp);
    @(posedge env.clk_core);
    env.rst_core_n <= 1'b0;
    env.u_host.abandon();
    env.rings_reset();
    repeat (reset_cycles) @(posedge env.clk_core);
    env.rst_core_n <= 1'b1;
    #1;
    env.u_host.read_addr(window_base, value, resp);
  endtask

  initial if (selected) begin
    logic [31:0] value;
    logic [1:0] resp;

    env.setup("top_event_empty", 1_500_000);
    void'(env.add_satellite(45.0));
    env.quiet = 1'b1;
    window_base = kg_reg_offset("EVENT_HEAD", 0);
    env.check(kg_reg_offset("EVENT_NOISE", 0) == window_base + 4 * (WINDOW_WORDS - 1), $sformatf(
              "window from %h to %h", window_base, kg_reg_offset("EVENT_NOISE", 0)));

    // Power up with a read of EVENT_HEAD in the first cycle after the core reset
    $display("[%0d] power-up reset", env.cycle);
    env.rst_core_n   = 1'b0;
    env.ant_rst_n[0] = 1'b0;
    env.ant_rst_n[1] = 1'b0;
    env.core_cycles(40);
    @(posedge env.ant_clk[0]);
    env.ant_rst_n[0] <= 1'b1;
    @(posedge env.ant_clk[1]);
    env.ant_rst_n[1] <= 1'b1;
    reset_reading_head(1, value, resp);
    env.check(resp == AXI_RESP_OKAY && value === 32'd0, $sformatf(
              "EVENT_HEAD %h (resp %0d) in the first cycle after the power-up reset", value, resp));
    check_empty("after the power-up reset");
    env.samples(300);
    check_empty("300 samples after the power-up reset");

    // Cycle the notch units of antenna 0 through six events, so every queue entry has held one
    $display("[%0d] notch events one at a time", env.cycle);
    step(0, NOTCH_FORCED, "after the pop of unit 0's start");
    step(1, NOTCH_FORCED, "after the pop of unit 1's start");
    step(0, NOTCH_OFF, "after the pop of unit 0's stop");
    step(1, NOTCH_OFF, "after the pop of unit 1's stop");
    step(0, NOTCH_FORCED, "after the pop of unit 0's second start");
    step(0, NOTCH_OFF, "after the pop of unit 0's second stop");

    // Queue two events, raise a third and reset the core while it is on its way
    $display("[%0d] core reset with events queued and one in flight", env.cycle);
    set_mode(0, NOTCH_FORCED);
    set_mode(1, NOTCH_FORCED);
    env.core_cycles(1000);
    env.read("MGR_EVENTS", value);
    env.check(value[env.shift("MGR_EVENTS_VALID")], $sformatf("events queued before the reset, MGR_EVENTS %h", value));
    set_mode(0, NOTCH_OFF);
    reset_reading_head(3, value, resp);
    env.check(resp == AXI_RESP_OKAY && value === 32'd0, $sformatf(
              "EVENT_HEAD %h (resp %0d) in the first cycle after the core reset", value, resp));
    check_empty("after the core reset");
    env.samples(500);
    check_empty("500 samples after the core reset");

    // Events run again after the reset
    $display("[%0d] notch events after the core reset", env.cycle);
    step(1, NOTCH_FORCED, "after the pop of the first event after the reset");
    step(1, NOTCH_OFF, "after the pop of the second event after the reset");
    env.finish();
  end
end
