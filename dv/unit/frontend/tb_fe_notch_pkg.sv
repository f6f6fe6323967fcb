// Notch reference model

// Model classes sit beside the package, and status fields are read by some tests only
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */

package tb_fe_notch_pkg;

  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  localparam int SECTIONS_PER_UNIT = REAL_IF_INPUT ? 2 : 1;
  localparam longint XF_LIMIT = 32767;
  localparam longint Y_LIMIT = 511;
  localparam longint D_LIMIT = (longint'(1) << 21) - 1;
  localparam longint Z_BOUND = longint'(1) << 28;
  localparam longint HALF = longint'(1) << 21;
  localparam longint REST_I = REAL_IF_INPUT ? HALF : 0;
  localparam longint COUNT_MAX = (longint'(1) << COUNT_W) - 1;
  localparam int GAIN_TABLE[16] = '{64, 67, 70, 73, 76, 79, 83, 87, 91, 95, 99, 103, 108, 112, 117, 123};

  function automatic longint bound_to(input longint value, input longint low, input longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic int highest_bit(input longint value);
    int index;
    index = 0;
    for (int bit_index = 0; bit_index < 63; bit_index++) begin
      if (value >= (longint'(1) << bit_index)) index = bit_index;
    end
    return index;
  endfunction

  function automatic int effective_a(input notch_unit_cfg_t cfg);
    int a;
    a = int'(cfg.a);
    if (a < NOTCH_A_MIN) return NOTCH_A_MIN;
    if (a > NOTCH_A_MAX) return NOTCH_A_MAX;
    return a;
  endfunction

  // Host zero as a 24-bit z0, zero when outside the bound
  function automatic void fixed_zero(input notch_cfg_t cfg, input int unit, output longint z0_i, output longint z0_q);
    longint fixed_i;
    longint fixed_q;
    fixed_i = longint'($signed(cfg.unit[unit].fixed_z.i));
    fixed_q = longint'($signed(cfg.unit[unit].fixed_z.q));
    if (fixed_i * fixed_i + fixed_q * fixed_q > Z_BOUND) begin
      z0_i = 0;
      z0_q = 0;
    end else begin
      z0_i = fixed_i <<< 8;
      z0_q = fixed_q <<< 8;
    end
  endfunction

  typedef struct {
    longint n;
    int     antenna;
    int     unit;
    bit     notching;
  } notch_event_model_t;

  // One first-order section
  class notch_section;
    longint z0_i;
    longint z0_q;
    longint xf_i;
    longint xf_q;
    longint power;
    longint pending_i;
    longint pending_q;
    bit     pending;
    bit     xf_clipped;
    bit     y_saturated;
    int     bound_refused;
    int     pulled_in;
    bit     half_plane;

    function new(input bit leader_of_pair = 1'b0);
      half_plane = leader_of_pair;
      clear();
      bound_refused = 0;
      pulled_in = 0;
    endfunction

    // A lite pair's leader rests at 0.5 and adapts in the half-plane of real part 0.5 and above
    function bit in_region(input longint v_i, input longint v_q);
      longint w_i;
      longint w_q;
      w_i = v_i >>> 8;
      w_q = v_q >>> 8;
      return w_i * w_i + w_q * w_q <= Z_BOUND && (!half_plane || v_i >= HALF);
    endfunction

    function void clear();
      z0_i  = half_plane ? HALF : 0;
      z0_q  = 0;
      xf_i  = 0;
      xf_q  = 0;
      power = 0;
      drop_pending();
    endfunction

    // Drop an update pending from the sample before
    function void drop_pending();
      pending_i = 0;
      pending_q = 0;
      pending   = 1'b0;
    endfunction

    function longint z_i();
      return z0_i >>> 8;
    endfunction

    function longint z_q();
      return z0_q >>> 8;
    endfunction

    function longint clip_xf(input longint value);
      if (value > XF_LIMIT || value < -XF_LIMIT - 1) xf_clipped = 1'b1;
      return bound_to(value, -XF_LIMIT - 1, XF_LIMIT);
    endfunction

    function longint sat_y(input longint value);
      if (value > Y_LIMIT || value < -Y_LIMIT) y_saturated = 1'b1;
      return bound_to(value, -Y_LIMIT, Y_LIMIT);
    endfunction

    // Run one sample with zero operand (zi, zq); adapt selects the update, and leak_up rounds the leak up
    function void run(input longint zi, input longint zq, input longint x_i, input longint x_q, input bit live,
                      input int a, input int step_shift, input bit adapt, input bit leak_up, output longint y_i,
                      output longint y_q);
      longint p_i;
      longint p_q;
      longint leak_i;
      longint leak_q;
      longint round_up;
      longint next_i;
      longint next_q;
      xf_clipped = 1'b0;
      y_saturated = 1'b0;

      // Form the shared product, leak, AR state and output
      p_i = (zi * xf_i - zq * xf_q + 8192) >>> 14;
      p_q = (zi * xf_q + zq * xf_i + 8192) >>> 14;
      round_up = leak_up ? (longint'(1) << a) - 1 : 0;
      leak_i = (p_i + round_up) >>> a;
      leak_q = (p_q + round_up) >>> a;
      if (live) begin
        next_i = clip_xf(x_i + p_i - leak_i);
        next_q = clip_xf(x_q + p_q - leak_q);
        y_i = sat_y(next_i - p_i);
        y_q = sat_y(next_q - p_q);
      end else begin
        next_i = clip_xf(p_i);
        next_q = clip_xf(p_q);
        y_i = 0;
        y_q = 0;
      end

      // Apply the update pending from the sample before, or pull the zero in when the bound refuses it
      if (pending) begin
        longint v_i;
        longint v_q;
        v_i = z0_i + pending_i;
        v_q = z0_q + pending_q;
        if (in_region(v_i, v_q)) begin
          z0_i = v_i;
          z0_q = v_q;
        end else begin
          longint inner_i;
          longint inner_q;
          bound_refused++;
          inner_i = z0_i - (z0_i >>> 12);
          inner_q = z0_q - (z0_q >>> 12);

          // A lite pair's leader keeps its zero when the pulled-in one leaves the half-plane
          if (!half_plane || inner_i >= HALF) begin
            z0_i = inner_i;
            z0_q = inner_q;
            pulled_in++;
          end
        end
        drop_pending();
      end

      // Set a new update, rounded to nearest, on a live sample
      if (live && adapt) begin
        longint g_i;
        longint g_q;
        longint half_step;
        int     exponent;
        int     shift;
        g_i = y_i * xf_i + y_q * xf_q;
        g_q = y_q * xf_i - y_i * xf_q;
        exponent = power < 2 ? 0 : highest_bit(power);
        shift = step_shift > a ? step_shift : a;
        half_step = longint'(1) << (shift + exponent - 1);
        pending_i = bound_to(((g_i <<< 22) + half_step) >>> (shift + exponent), -D_LIMIT, D_LIMIT);
        pending_q = bound_to(((g_q <<< 22) + half_step) >>> (shift + exponent), -D_LIMIT, D_LIMIT);
        pending = 1'b1;
        power = power + (((next_i * next_i + next_q * next_q) - power) >>> 5);
      end

      xf_i = next_i;
      xf_q = next_q;
    endfunction
  endclass

  // Cascade, requantizer, flag and events of one antenna
  class notch_model;
    int           antenna;
    notch_section sections       [NOTCH_UNITS][SECTIONS_PER_UNIT];
    bit           engaged        [NOTCH_UNITS];
    longint       run_count      [NOTCH_UNITS];
    bit           notching       [NOTCH_UNITS];
    bit           was_notching   [NOTCH_UNITS];
    notch_mode_e  last_mode      [NOTCH_UNITS];
    bit           xf_limit       [NOTCH_UNITS];
    longint       engage_count   [NOTCH_UNITS];
    longint       clip_count     [NOTCH_UNITS];
    longint       status_z_i     [NOTCH_UNITS];
    longint       status_z_q     [NOTCH_UNITS];
    longint       used_z_i       [NOTCH_UNITS];
    longint       used_z_q       [NOTCH_UNITS];
    longint       power_out;
    int           gain;
    longint       out_clip_count;
    bit           flag;
    bit           any_notched;
    longint       last_notched;
    bit           antenna_notching;
    int           out_i;
    int           out_q;
    longint       cascade_i;
    longint       cascade_q;
    longint       samples;
    longint       notched_samples;
    notch_event_model_t events[$];

    function new(input int antenna_index);
      antenna = antenna_index;
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        for (int section = 0; section < SECTIONS_PER_UNIT; section++) begin
          sections[unit][section] = new(REAL_IF_INPUT && section == 0);
        end
      end
      reset();
    endfunction

    // Core reset: clear everything without events
    function void reset();
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        for (int section = 0; section < SECTIONS_PER_UNIT; section++) sections[unit][section].clear();
        engaged[unit] = 1'b0;
        run_count[unit] = 0;
        notching[unit] = 1'b0;
        was_notching[unit] = 1'b0;
        last_mode[unit] = NOTCH_OFF;
        xf_limit[unit] = 1'b0;
        engage_count[unit] = 0;
        clip_count[unit] = 0;
        status_z_i[unit] = REST_I >>> 8;
        status_z_q[unit] = 0;
        used_z_i[unit] = 0;
        used_z_q[unit] = 0;
      end
      power_out = 0;
      gain = 0;
      out_clip_count = 0;
      flag = 1'b0;
      any_notched = 1'b0;
      last_notched = 0;
      antenna_notching = 1'b0;
      samples = 0;
      notched_samples = 0;
      events = {};
    endfunction

    function int gain_code(input notch_cfg_t cfg);
      longint r;
      int     e;
      int     l;
      int     g;
      if (cfg.gain_override) return int'(cfg.gain_value);
      r = power_out < 8 ? 8 : power_out;
      e = highest_bit(r);
      l = 8 * e + int'((r >> (e - 3)) & 7);
      g = int'(cfg.level) + 96 - l;
      if (g < 0) g = 0;
      if (g > 255) g = 255;
      return g;
    endfunction

    function int requantize(input longint c, input int g, output bit clipped);
      longint scaled;
      scaled = (c * GAIN_TABLE[g&15] * (longint'(1) << (g >> 4)) + 2048) >>> 12;
      clipped = scaled > 31 || scaled < -31;
      return int'(bound_to(scaled, -31, 31));
    endfunction

    // The second unit in auto acts as in off for every sample that the first unit does not notch.
    // Call it only after notching[0] holds the current sample's value.
    function notch_mode_e unit_mode(input notch_cfg_t cfg, input int unit);
      if (unit > 0 && cfg.unit[unit].mode == NOTCH_AUTO && !notching[0]) return NOTCH_OFF;
      return cfg.unit[unit].mode;
    endfunction

    // Run the blanker's sample of slot n; live is 0 for a blanked or absent sample
    function void step(input int b_i, input int b_q, input bit live, input longint n, input notch_cfg_t cfg);
      longint x_i;
      longint x_q;
      bit     adapting[NOTCH_UNITS];

      // Apply each unit's mode and find its notching for this sample
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        notch_mode_e mode;
        mode = unit_mode(cfg, unit);
        if (mode == NOTCH_OFF) begin
          for (int section = 0; section < SECTIONS_PER_UNIT; section++) sections[unit][section].clear();
        end
        if (mode == NOTCH_FIXED) begin
          fixed_zero(cfg, unit, sections[unit][0].z0_i, sections[unit][0].z0_q);
          sections[unit][0].drop_pending();
        end
        if (last_mode[unit] == NOTCH_FIXED && (mode == NOTCH_AUTO || mode == NOTCH_FORCED) &&
            !sections[unit][0].in_region(sections[unit][0].z0_i, sections[unit][0].z0_q)) begin
          sections[unit][0].z0_i = REST_I;
          sections[unit][0].z0_q = 0;
        end
        last_mode[unit] = mode;
        if (mode != NOTCH_AUTO) begin
          engaged[unit] = 1'b0;
          run_count[unit] = 0;
        end
        notching[unit] = mode == NOTCH_FORCED || mode == NOTCH_FIXED || (mode == NOTCH_AUTO && engaged[unit]);
      end
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        notch_mode_e mode;
        mode = unit_mode(cfg, unit);
        adapting[unit] = mode == NOTCH_FORCED || mode == NOTCH_AUTO;
      end

      // Report each change of notching with its first sample
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        if (notching[unit] != was_notching[unit]) begin
          notch_event_model_t event_record;
          event_record.n = n;
          event_record.antenna = antenna;
          event_record.unit = unit;
          event_record.notching = notching[unit];
          events.push_back(event_record);
          if (notching[unit] && engage_count[unit] < COUNT_MAX) engage_count[unit]++;
        end
        was_notching[unit] = notching[unit];
      end

      // Run the cascade
      x_i = longint'(b_i) * 4;
      x_q = longint'(b_q) * 4;
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        int     a;
        int     step_shift;
        longint zi;
        longint zq;
        a = effective_a(cfg.unit[unit]);
        step_shift = int'(cfg.unit[unit].step_shift);
        zi = sections[unit][0].z_i();
        zq = sections[unit][0].z_q();
        used_z_i[unit] = zi;
        used_z_q[unit] = zq;
        if (unit_mode(cfg, unit) != NOTCH_OFF) begin
          bit saturated;
          saturated = 1'b0;
          for (int section = 0; section < SECTIONS_PER_UNIT; section++) begin
            longint y_i;
            longint y_q;
            longint section_zi;
            bit     leak_up;
            section_zi = section == 0 ? zi : -zi;

            // Round the leak up in odd samples, and in even ones for a lite pair's follower
            leak_up = n[0] ^ (section == 1);
            sections[unit][section].run(section_zi, zq, x_i, x_q, live, a, step_shift, section == 0 && adapting[unit],
                                        leak_up, y_i, y_q);
            if (sections[unit][section].xf_clipped) xf_limit[unit] = 1'b1;
            if (notching[unit]) begin
              saturated |= sections[unit][section].y_saturated;
              x_i = y_i;
              x_q = y_q;
            end
          end

          // Count a sample once however many sections of a pair saturate
          if (saturated && clip_count[unit] < COUNT_MAX) clip_count[unit]++;
        end

        // Count the run toward a change of the engaged state
        if (unit_mode(cfg, unit) == NOTCH_AUTO) begin
          longint m;
          longint hold;
          m = (zi * zi + zq * zq) >>> 12;
          hold = cfg.unit[unit].hold == 0 ? 1 : longint'(cfg.unit[unit].hold);
          if ((!engaged[unit] && m > longint'(cfg.unit[unit].on_threshold)) ||
              (engaged[unit] && m < longint'(cfg.unit[unit].off_threshold))) begin
            run_count[unit]++;
          end else begin
            run_count[unit] = 0;
          end
          if (run_count[unit] >= hold) begin
            engaged[unit] = !engaged[unit];
            run_count[unit] = 0;
          end
        end
        status_z_i[unit] = sections[unit][0].z_i();
        status_z_q[unit] = sections[unit][0].z_q();
      end
      cascade_i = x_i;
      cascade_q = x_q;

      // Requantize with the gain from the power of earlier samples
      antenna_notching = 1'b0;
      for (int unit = 0; unit < NOTCH_UNITS; unit++) antenna_notching |= notching[unit];
      gain = gain_code(cfg);
      if (antenna_notching) begin
        bit clipped_i;
        bit clipped_q;
        out_i = requantize(x_i, gain, clipped_i);
        out_q = requantize(x_q, gain, clipped_q);
        if ((clipped_i || clipped_q) && out_clip_count < COUNT_MAX) out_clip_count++;
        notched_samples++;
      end else begin
        out_i = b_i;
        out_q = b_q;
      end
      if (live) power_out = power_out + (((x_i * x_i + x_q * x_q) - power_out) >>> 5);

      // Hold the flag for settle samples after the last notched one
      if (antenna_notching) begin
        any_notched = 1'b1;
        last_notched = n;
      end
      flag = any_notched && (n - last_notched <= longint'(cfg.settle));
      samples++;
    endfunction

    function longint power_of(input int unit);
      return sections[unit][0].power;
    endfunction

    function longint z_magnitude2(input int unit);
      return status_z_i[unit] * status_z_i[unit] + status_z_q[unit] * status_z_q[unit];
    endfunction
  endclass

  // Settings of the specification's defaults
  function automatic notch_cfg_t notch_default_cfg();
    notch_cfg_t cfg;
    cfg = '0;
    for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
      cfg.unit[unit].mode = NOTCH_OFF;
      cfg.unit[unit].a = 4'd6;
      cfg.unit[unit].step_shift = 4'd10;
      cfg.unit[unit].on_threshold = 16'd32768;
      cfg.unit[unit].off_threshold = REAL_IF_INPUT ? 16'd24576 : 16'd16384;
      cfg.unit[unit].hold = 16'd2048;
      cfg.unit[unit].fixed_z = '0;
    end
    cfg.settle = REAL_IF_INPUT ? 32'd49_104_000 : 32'd122_760_000;
    cfg.level = REAL_IF_INPUT ? 8'd15 : 8'd49;
    cfg.gain_override = 1'b0;
    cfg.gain_value = 8'd64;
    return cfg;
  endfunction

endpackage
