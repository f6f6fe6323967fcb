// Decimator against a direct-form filter model, and its group delay

if (1) begin : fe_decimator
  bit selected = kg_tb_test_pkg::picked("fe_decimator");

  localparam real TONE_HZ = 1.0e6;

  real sum_re;
  real sum_im;
  longint outputs;
  bit measure;

  // Correlate each output with the tone at its documented input time
  always @(posedge clk) begin
    if (rst_n && measure && decim.valid) begin
      real m;
      real t0;
      real f_in;
      real phase;
      real z_re;
      real z_im;
      m = real'(decim.sample_n) - GROUP_DELAY_MODEL - real'(first_n[0]);
      t0 = log_phase_t[0][first_index[0]];
      f_in = REAL_IF_INPUT ? real'(SAMPLE_RATE_HZ) / 4.0 + TONE_HZ : TONE_HZ;
      phase = 2.0 * PI * f_in * t0 + 2.0 * PI * TONE_HZ * m / real'(SAMPLE_RATE_HZ);

      // The lite mix turns with n, not with the sample time
      if (REAL_IF_INPUT) phase -= PI / 2.0 * real'(first_n[0] % 4);
      z_re = real'(2 * int'(decim.sample[0].i) + 1);
      z_im = real'(2 * int'(decim.sample[0].q) + 1);
      sum_re += z_re * $cos(phase) + z_im * $sin(phase);
      sum_im += z_im * $cos(phase) - z_re * $sin(phase);
      outputs++;
    end
  end

  initial if (selected) begin
    fe_cfg_t cfg;
    real error_degrees;
    real tap_centre;
    real tap_sum;
    #1;
    model_enable = 1'b1;

    // The documented delay is the centre of the tap table
    tap_centre = 0.0;
    tap_sum = 0.0;
    for (int t = 0; t < NUM_TAPS_MODEL; t++) begin
      tap_centre += real'(t * tap(t));
      tap_sum += real'(tap(t));
      check(tap(t) == tap(NUM_TAPS_MODEL - 1 - t), $sformatf("tap %0d is not symmetric", t));
    end
    check(tap_centre / tap_sum == GROUP_DELAY_MODEL, $sformatf("tap centre %0.2f", tap_centre / tap_sum));

    // Random codes first: every code and phase through the model
    $display("fe_decimator: random input");
    for (int a = 0; a < NA; a++) ant_offset[a] = rng.uniform();
    start();
    wait_slots(200 * DECIMATION);

    // Noisy tone through the front-end model
    $display("fe_decimator: 1 MHz tone");
    pairing_check = 1'b0;
    for (int a = 0; a < NA; a++) begin
      sigma[a] = REAL_IF_INPUT ? 1.0 : 3.0;
      tone_amp[a] = REAL_IF_INPUT ? 1.6 : 8.0;
      tone_hz[a] = TONE_HZ;
      ant_mode[a] = MODE_ANALOG;
    end
    track_enable = 1'b0;
    reset_core(4);
    cfg = plain_cfg();
    for (int a = 0; a < NA; a++) fe_cfg[a] = cfg;
    wait_slots(10 * DECIMATION);
    track_enable = 1'b1;
    for (int a = 1; a < NA; a++) track_antenna[a] = 1'b0;
    realign_stream(0, 0, 1 << 20);
    wait_slots(ALIGN_LEN + 8);
    measure = 1'b1;
    wait_slots(1500 * DECIMATION);
    measure = 1'b0;

    error_degrees = $atan2(sum_im, sum_re) * 180.0 / PI;
    $display("fe_decimator: %0d outputs, phase error %0.2f degrees at %0.1f samples delay", outputs, error_degrees,
             GROUP_DELAY_MODEL);
    check(outputs > 1000, "too few outputs measured");
    check(error_degrees < 2.5 && error_degrees > -2.5, $sformatf(
          "tone phase off by %0.2f degrees, %0.2f samples",
          error_degrees,
          error_degrees / 360.0 * real'(SAMPLE_RATE_HZ) / TONE_HZ
          ));
    check(decim_seen > 1600, $sformatf("only %0d decimated samples checked", decim_seen));
    finish("fe_decimator");
  end
end
