// A CW switched on and off twice: events, interrupt, record flag and requantizer

if (1) begin : top_notch_switch
  bit selected = kg_tb_test_pkg::picked("top_notch_switch");

  localparam int BURSTS = 2;
  localparam int BURST_MS = 2;
  localparam int DISENGAGE_MS = 3;

  // Pick a settle so that the flag's last sample falls just before (or on) a measurement epoch well ahead
  task automatic place_settle(longint last_notched, bit on_epoch, input longint start, output longint epoch);
    longint n;
    longint settle;
    env.read_sample(n);
    epoch = start + ((n + NOTCH_MS / 2 - start) / NOTCH_MS + 1) * NOTCH_MS;
    settle = on_epoch ? epoch - last_notched : epoch - 1 - last_notched;
    notch_set_settle(0, settle);
    $display("[%0d] settle %0d samples, so the flag's last sample is %0d and the epoch at %0d reads %0d", env.cycle,
             settle, last_notched + settle, epoch, on_epoch);
  endtask

  initial if (selected) begin
    automatic int satellites[$];
    automatic real offset_hz;
    automatic real tones[$];
    automatic real no_tones[$];
    automatic longint n;
    automatic longint meas_start;
    automatic longint on_n;
    automatic longint off_n;
    automatic longint epoch;
    automatic logic [31:0] value;
    automatic notch_unit_t unit;
    automatic bit flag;
    automatic int gain;
    automatic int clips;
    automatic int clips_before;

    notch_bring_up("top_notch_switch", 64'd20_000_000);
    for (int s = 0; s < 2; s++) satellites.push_back(env.add_satellite(45.0));
    // Unit 1 stays off, so the flag follows unit 0 alone and its hold can be placed on both sides of an epoch
    notch_unit(0, 0, NOTCH_AUTO);
    notch_unit(0, 1, NOTCH_OFF);
    notch_start(0, satellites, 0);
    env.read("MEAS_START_LO", value);
    meas_start = longint'(value);
    env.read("MEAS_START_HI", value);
    meas_start += longint'(value[15:0]) << 32;
    notch_run(1, 1'b1, "noise");
    env.samples(NOTCH_MS / 4);
    notch_check_gain(0, no_tones, "on noise, nothing notched");

    offset_hz = (REAL_IF_INPUT ? -700.0e3 : -800.0e3) - 1.0e3 * real'(env.random.range(0, 100));
    tones.push_back(offset_hz);
    if (REAL_IF_INPUT) tones.push_back(notch_wrap_hz(real'(SAMPLE_RATE_HZ) / 2.0 - offset_hz));
    for (int burst = 0; burst < BURSTS; burst++) begin
      automatic int engage;
      automatic int disengage;
      automatic longint last_notched;

      // CW on, engage, interrupt and the output level while notching
      env.write("IRQ_STATUS", 1 << env.shift("IRQ_STATUS_NOTCH"));
      env.read_sample(n);
      on_n  = n + 300;
      off_n = on_n + BURST_MS * NOTCH_MS;
      void'(notch_cw($sformatf("burst %0d", burst), 10.0, offset_hz, 0, on_n, off_n));
      notch_read_output(0, flag, gain, clips_before);
      for (int step = 0; step < 15 && notch_find(0, 0, 1'b1, on_n) < 0; step++) begin
        env.samples(NOTCH_MS / 10);
        notch_poll_events();
      end
      engage = notch_find(0, 0, 1'b1, on_n);
      env.check(engage >= 0, $sformatf("burst %0d: unit 0 engages", burst));
      if (engage < 0) break;
      env.check(notch_events[engage].sample > on_n && notch_events[engage].sample <= on_n + NOTCH_MS, $sformatf(
                "burst %0d: engage at sample %0d, CW on at %0d", burst, notch_events[engage].sample, on_n));
      env.read("IRQ_STATUS", value);
      env.check(value[env.shift("IRQ_STATUS_NOTCH")], $sformatf("burst %0d: IRQ_STATUS.NOTCH after the engage", burst));
      env.write("IRQ_STATUS", 1 << env.shift("IRQ_STATUS_NOTCH"));
      env.samples(400);
      notch_read_unit(0, 0, unit);
      env.check(unit.notching && unit.engage_count == burst + 1, $sformatf(
                "burst %0d: unit 0 notching %0d, engage count %0d", burst, unit.notching, unit.engage_count));
      notch_read_output(0, flag, gain, clips);
      env.check(flag, $sformatf("burst %0d: notch flag set while notching", burst));
      env.check(clips - clips_before <= 160, $sformatf(
                "burst %0d: %0d requantizer clips across the engage", burst, clips - clips_before));
      notch_check_gain(0, tones, $sformatf("burst %0d notching", burst));
      notch_run(1, 1'b0, $sformatf("burst %0d", burst));

      // CW off, disengage within the decay of the zero and the hold
      env.read_sample(n);
      if (n < off_n) env.samples(off_n - n);
      notch_read_output(0, flag, gain, clips_before);
      for (int step = 0; step < 10 * DISENGAGE_MS && notch_find(0, 0, 1'b0, off_n) < 0; step++) begin
        env.samples(NOTCH_MS / 10);
        notch_poll_events();
      end
      disengage = notch_find(0, 0, 1'b0, off_n);
      env.check(disengage >= 0, $sformatf("burst %0d: unit 0 disengages within %0d ms of the CW's end", burst,
                                          DISENGAGE_MS));
      if (disengage < 0) break;
      last_notched = notch_events[disengage].sample - 1;
      $display("[%0d] burst %0d: notched samples %0d to %0d, CW on %0d to %0d", env.cycle, burst,
               notch_events[engage].sample, last_notched, on_n, off_n - 1);
      env.read("IRQ_STATUS", value);
      env.check(value[env.shift("IRQ_STATUS_NOTCH")], $sformatf("burst %0d: IRQ_STATUS.NOTCH after the disengage",
                                                                burst));
      notch_read_unit(0, 0, unit);
      env.check(!unit.notching, $sformatf("burst %0d: unit 0 no longer notching", burst));
      notch_read_output(0, flag, gain, clips);
      env.check(clips == clips_before, $sformatf("burst %0d: requantizer clip count %0d to %0d after notching ends",
                                                 burst, clips_before, clips));
      env.samples(400);
      notch_check_gain(0, no_tones, $sformatf("burst %0d after the disengage", burst));

      // Flag held for the settle time; the epoch after the hold reads 0 in the first burst, 1 in the second
      place_settle(last_notched, burst == 1, meas_start, epoch);
      notch_run(int'((epoch - n) / NOTCH_MS) + 2, 1'b0, $sformatf("burst %0d hold", burst));
      env.read_sample(n);
      notch_read_output(0, flag, gain, clips);
      env.check(!flag && !env.notch_flag_expected(0, n), $sformatf(
                "burst %0d: notch flag %0d at sample %0d, after the settle time", burst, flag, n));

      // Restore the default hold, which sets the flag again from the same last notched sample
      notch_set_settle(0, REAL_IF_INPUT ? 49_104_000 : 122_760_000);
    end
    env.check(env.notch_flag_set > 0, $sformatf("%0d measurement records with the notch flag", env.notch_flag_set));
    foreach (notch_channels[i]) begin
      env.check(!notch_was_lost[notch_channels[i]], $sformatf("channel %0d keeps its track", notch_channels[i]));
    end
    env.finish();
  end
end
