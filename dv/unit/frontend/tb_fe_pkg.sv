// Front end testbench models

// The random stream is a class beside the models, and model fields serve different tests
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off WIDTHEXPAND */
// The survey decode sits behind a build check that the lite build never takes
/* verilator lint_off SELRANGE */

package tb_fe_pkg;

  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import tb_fe_notch_pkg::*;

  localparam real PI = 3.14159265358979323846;

  // Hash a seed name to a seed
  function automatic longint unsigned seed_of(input string name);
    longint unsigned hash;
    hash = 64'hcbf29ce484222325;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ longint'(name[index])) * 64'h100000001b3;
    end
    return hash == 0 ? 64'h1 : hash;
  endfunction

  // Portable random stream
  class rng_t;
    longint unsigned state;

    function new(input longint unsigned seed);
      state = seed == 0 ? 64'h9e3779b97f4a7c15 : seed;
    endfunction

    function automatic int unsigned next32();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function automatic int unsigned below(input int unsigned limit);
      return next32() % limit;
    endfunction

    function automatic real uniform();
      return (real'(next32()) + 0.5) / 4294967296.0;
    endfunction

    function automatic real gaussian();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
    endfunction
  endclass

  // Decimator taps and thresholds as listed in the specification
  localparam int SURVEY_TAPS[60] = '{
      2,
      3,
      4,
      4,
      3,
      1,
      -2,
      -7,
      -14,
      -21,
      -29,
      -38,
      -44,
      -48,
      -48,
      -43,
      -31,
      -12,
      16,
      51,
      94,
      143,
      197,
      252,
      307,
      359,
      404,
      441,
      467,
      480,
      480,
      467,
      441,
      404,
      359,
      307,
      252,
      197,
      143,
      94,
      51,
      16,
      -12,
      -31,
      -43,
      -48,
      -48,
      -44,
      -38,
      -29,
      -21,
      -14,
      -7,
      -2,
      1,
      3,
      4,
      4,
      3,
      2
  };
  localparam int LITE_TAPS[24] = '{
      2,
      3,
      -1,
      -14,
      -34,
      -48,
      -35,
      24,
      132,
      270,
      400,
      480,
      480,
      400,
      270,
      132,
      24,
      -35,
      -48,
      -34,
      -14,
      -1,
      3,
      2
  };
  localparam int NUM_TAPS_MODEL = 6 * DECIMATION;
  localparam int THRESHOLD_MODEL = DECIMATION == 10 ? 9216 : 1312;
  localparam real GROUP_DELAY_MODEL = DECIMATION == 10 ? 29.5 : 11.5;

  function automatic int tap(input int index);
    return DECIMATION == 10 ? SURVEY_TAPS[index] : LITE_TAPS[index];
  endfunction

  function automatic int clip(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int abs_of(input int value);
    return value < 0 ? -value : value;
  endfunction

  // Floor of value / 2^shift
  function automatic longint floor_shift(input longint value, input int shift);
    longint divisor;
    longint quotient;
    divisor  = longint'(1) << shift;
    quotient = value / divisor;
    if (value < 0 && quotient * divisor != value) quotient -= 1;
    return quotient;
  endfunction

  // Lite input value of one raw code
  function automatic int lite_value(input raw_sample_t code);
    int value;
    value = code[0] ? 3 : 1;
    return code[1] ? -value : value;
  endfunction

  // Mix a lite value to baseband with the slot's n
  function automatic void mix(input int value, input longint n, output int i, output int q);
    case (n % 4)
      0: begin
        i = value;
        q = 0;
      end
      1: begin
        i = 0;
        q = -value;
      end
      2: begin
        i = -value;
        q = 0;
      end
      default: begin
        i = 0;
        q = value;
      end
    endcase
  endfunction

  // Decode one raw code and mix it with the slot's n
  function automatic void decode(input raw_sample_t code, input longint n, output int i, output int q);
    if (REAL_IF_INPUT) begin
      mix(lite_value(code), n, i, q);
    end else begin
      int code_i;
      int code_q;
      code_i = code[RAW_SAMPLE_W-1:RAW_SAMPLE_W-4];
      code_q = code[3:0];
      if (code_i >= 8) code_i -= 16;
      if (code_q >= 8) code_q -= 16;
      i = 2 * code_i + 1;
      q = 2 * code_q + 1;
    end
  endfunction

  function automatic int quantize2(input longint value);
    if (value >= THRESHOLD_MODEL) return 1;
    if (value >= 0) return 0;
    if (value >= -THRESHOLD_MODEL) return -1;
    return -2;
  endfunction

  // Processing chain of one antenna, written from the specification
  class chain_model;
    longint dc            [2];
    longint window_count;
    longint window_high;
    longint high_count;
    int     gain;
    longint blank_count;
    int     history_i     [$];
    int     history_q     [$];
    int     decim_i;
    int     decim_q;
    bit     decim_due;
    int     out_i;
    int     out_q;
    int     level_i;
    int     level_q;
    int     blank_i;
    int     blank_q;
    bit     live;
    bit     window_closed;
    notch_model notch;

    function new(input int antenna = 0);
      notch = new(antenna);
      reset();
    endfunction

    function void reset();
      dc = '{0, 0};
      window_count = 0;
      window_high = 0;
      high_count = 0;
      gain = 32;
      blank_count = 0;
      history_i = {};
      history_q = {};
      decim_due = 0;
      notch.reset();
    endfunction

    function int dc_step(input int rail, input int x, input fe_cfg_t cfg);
      int y;
      if (!cfg.dc_enable) begin
        dc[rail] = 0;
        return x;
      end
      y = clip(x - int'(floor_shift(dc[rail] + 32768, 16)), 31);
      dc[rail] = dc[rail] + floor_shift((longint'(x) <<< 16) - dc[rail], int'(cfg.dc_shift));
      return y;
    endfunction

    // Run one slot; present is 0 for a zero sample of antenna 1
    function void step(input raw_sample_t code, input bit present, input longint n, input fe_cfg_t cfg,
                       input notch_cfg_t notch_cfg);
      int x_i;
      int x_q;
      window_closed = 0;
      live = 0;
      if (present) begin
        // Lite removes DC from the real IF value before the mix
        if (REAL_IF_INPUT) begin
          mix(dc_step(0, lite_value(code), cfg), n, level_i, level_q);
        end else begin
          decode(code, n, x_i, x_q);
          level_i = dc_step(0, x_i, cfg);
          level_q = dc_step(1, x_q, cfg);
        end

        // AGC on the sample before blanking
        begin
          bit high;
          longint last;
          high = abs_of(level_i) >= int'(cfg.agc_level) || abs_of(level_q) >= int'(cfg.agc_level);
          last = (longint'(1) << cfg.agc_window_log2) - 1;
          if (window_count >= last) begin
            high_count = window_high + longint'(high);
            window_count = 0;
            window_high = 0;
            window_closed = 1;
            if (cfg.agc_enable && !cfg.gain_override) begin
              if (high_count > longint'(cfg.agc_target) && gain > 0) gain--;
              else if (high_count < longint'(cfg.agc_target) && gain < 63) gain++;
            end
          end else begin
            window_count++;
            window_high += longint'(high);
          end
        end

        if (cfg.blank_enable && (abs_of(
                level_i
            ) > int'(cfg.blank_threshold) || abs_of(
                level_q
            ) > int'(cfg.blank_threshold))) begin
          blank_i = 0;
          blank_q = 0;
          if (blank_count < 64'hffff_ffff) blank_count++;
        end else begin
          blank_i = level_i;
          blank_q = level_q;
          live = 1;
        end
      end else begin
        if (!cfg.dc_enable) dc = '{0, 0};
        blank_i = 0;
        blank_q = 0;
      end

      // Notch cascade and requantizer
      notch.step(blank_i, blank_q, live, n, notch_cfg);
      out_i = notch.out_i;
      out_q = notch.out_q;

      // Decimate by direct convolution
      history_i.push_front(out_i);
      history_q.push_front(out_q);
      if (history_i.size() > NUM_TAPS_MODEL) begin
        void'(history_i.pop_back());
        void'(history_q.pop_back());
      end
      decim_due = (n % DECIMATION) == DECIMATION - 1;
      if (decim_due) begin
        longint sum_i;
        longint sum_q;
        sum_i = 0;
        sum_q = 0;
        for (int t = 0; t < history_i.size(); t++) begin
          sum_i += longint'(tap(t)) * history_i[t];
          sum_q += longint'(tap(t)) * history_q[t];
        end
        decim_i = quantize2(sum_i);
        decim_q = quantize2(sum_q);
      end
    endfunction

    function int dc_status(input int rail);
      return int'(floor_shift(dc[rail], 8));
    endfunction

    function int gain_out(input fe_cfg_t cfg);
      return cfg.gain_override ? int'(cfg.gain_value) : gain;
    endfunction
  endclass

endpackage
