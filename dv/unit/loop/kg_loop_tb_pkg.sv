// Loop engine testbench models

/* verilator lint_off UNUSEDSIGNAL */
// The models keep whole records and state that each test reads only in part.
/* verilator lint_off UNUSEDPARAM */
// Constants of the models are shared with tests that use only some of them.

package kg_loop_tb_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real TWO_POW_32 = 4294967296.0;
  localparam real CHIP_RATE_HZ = 1.023e6;
  localparam real CARRIER_HZ = 1575.42e6;
  localparam real SAMPLE_RATE = real'(SAMPLE_RATE_HZ);
  localparam int SAMPLES_PER_MS = SAMPLE_RATE_HZ / 1000;

  localparam longint CHIPS_PER_MS_L = longint'(CHIPS_PER_MS);
  localparam longint MS_PER_CODE_L = longint'(MS_PER_CODE);
  localparam longint PRIMARY_LEN_L = longint'(PRIMARY_LEN);
  localparam longint SECONDARY_LEN_L = longint'(SECONDARY_LEN);

  localparam int CODE_DATA = 0;
  localparam int CODE_PILOT = 1;

  // Signal component amplitudes, total power one
  localparam real AMP_DATA = 0.5;
  localparam real AMP_PILOT_BOC11 = 0.81184450;  // sqrt(29/44)
  localparam real AMP_PILOT_BOC61 = 0.30151134;  // sqrt(1/11)

  typedef struct {
    real re;
    real im;
  } cplx_t;

  function automatic cplx_t cplx(real re, real im);
    cplx_t value;
    value.re = re;
    value.im = im;
    return value;
  endfunction

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    return cplx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction

  function automatic cplx_t cmul_conj(cplx_t a, cplx_t b);
    return cplx(a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im);
  endfunction

  function automatic cplx_t cadd(cplx_t a, cplx_t b);
    return cplx(a.re + b.re, a.im + b.im);
  endfunction

  function automatic cplx_t cscale(cplx_t a, real k);
    return cplx(a.re * k, a.im * k);
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real wrap_half(real x);
    return x - $floor(x + 0.5);
  endfunction

  // FNV-1a over the seed name
  function automatic longint unsigned seed_from_name(string name);
    longint unsigned hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = hash ^ longint'(name[i]);
      hash = hash * 64'h0000_0100_0000_01B3;
    end
    return hash;
  endfunction

  // Random source identical in every simulator
  /* verilator lint_off DECLFILENAME */
  // The models are classes of this package, so their names differ from the file name.
  class kg_loop_rng;
    longint unsigned state;
    bit              have_spare;
    real             spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      have_spare = 1'b0;
      spare = 0.0;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // Uniform in (0, 1]
    function real uniform();
      return (real'(next64() >> 11) + 1.0) / 9007199254740992.0;
    endfunction

    function int range(int low, int high);
      return low + int'(next64() % longint'(unsigned'(high - low + 1)));
    endfunction

    function bit coin();
      return next64() >= 64'h8000_0000_0000_0000;
    endfunction

    function real normal();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * PI * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // Subcarrier sign of order n (half-periods of 1/(2n) chip), sine phased
  function automatic int subcarrier_sign(int order, real phase);
    int half_index = int'($floor(phase * 2.0 * order));
    return (half_index % 2 == 0) ? 1 : -1;
  endfunction

  // Mean product of two code-and-subcarrier waveforms on a random code.
  // Waveform one has code phase v and subcarrier phase v + sub1. Waveform
  // two leads by code_lead in code and has subcarrier phase v + sub2. Only
  // the part of the chip where both carry the same chip contributes.
  function automatic real boc_corr(int order1, real sub1, int order2, real code_lead, real sub2);
    real points[$];
    real low, high, point, mid, total;
    int first, last;
    if (code_lead >= 1.0 || code_lead <= -1.0) return 0.0;
    low  = (code_lead < 0.0) ? -code_lead : 0.0;
    high = (code_lead > 0.0) ? 1.0 - code_lead : 1.0;
    points.push_back(low);
    points.push_back(high);

    // Collect subcarrier edges of both waveforms
    first = int'($floor((low + sub1) * 2.0 * order1));
    last  = int'($ceil((high + sub1) * 2.0 * order1));
    for (int k = first; k <= last; k++) begin
      point = real'(k) / (2.0 * order1) - sub1;
      if (point > low && point < high) points.push_back(point);
    end
    first = int'($floor((low + sub2) * 2.0 * order2));
    last  = int'($ceil((high + sub2) * 2.0 * order2));
    for (int k = first; k <= last; k++) begin
      point = real'(k) / (2.0 * order2) - sub2;
      if (point > low && point < high) points.push_back(point);
    end
    points.sort();

    // Integrate the sign product between edges
    total = 0.0;
    for (int i = 0; i + 1 < points.size(); i++) begin
      if (points[i+1] > points[i]) begin
        mid = 0.5 * (points[i] + points[i+1]);
        total += (points[i+1] - points[i]) * real'(subcarrier_sign(
            order1, mid + sub1
        ) * subcarrier_sign(
            order2, mid + sub2
        ));
      end
    end
    return total;
  endfunction

  // One part of a replica or of the signal
  typedef struct {
    int    code;
    int    order;
    real   code_lead;
    real   subc_lead;
    cplx_t weight;
  } wave_term_t;

  localparam int MAX_TERMS = 2;

  typedef struct {
    int         count;
    wave_term_t term[MAX_TERMS];
  } wave_t;

  function automatic wave_term_t make_term(int code, int order, real code_lead, real subc_lead, cplx_t weight);
    wave_term_t term;
    term.code = code;
    term.order = order;
    term.code_lead = code_lead;
    term.subc_lead = subc_lead;
    term.weight = weight;
    return term;
  endfunction

  // Correlation sum(a * conj(b)) per sample of two waves
  function automatic cplx_t wave_corr(wave_t a, wave_t b);
    cplx_t total = cplx(0.0, 0.0);
    real   rho;
    for (int i = 0; i < a.count; i++) begin
      for (int j = 0; j < b.count; j++) begin
        if (a.term[i].code == b.term[j].code) begin
          rho = boc_corr(
              a.term[i].order,
              a.term[i].subc_lead - a.term[i].code_lead,
              b.term[j].order,
              b.term[j].code_lead - a.term[i].code_lead,
              b.term[j].subc_lead - a.term[i].code_lead
          );
          total = cadd(total, cscale(cmul_conj(a.term[i].weight, b.term[j].weight), rho));
        end
      end
    end
    return total;
  endfunction

  // Tap replica geometry, all offsets in chips
  typedef struct {
    real code_half_spacing;
    real subc_half_spacing;
    real subc_offset;
    int  qmboc_weight_boc11;
    int  qmboc_weight_boc61;
  } tap_geometry_t;

  // Replica of one tap, relative to the prompt code phase
  function automatic wave_t tap_wave(int tap, tap_geometry_t geometry);
    wave_t wave;
    real   code_lead = 0.0;
    real   subc_lead = geometry.subc_offset;
    wave.count = 1;
    case (tap)
      TAP_DATA_P: begin
        wave.term[0] = make_term(CODE_DATA, 1, 0.0, subc_lead, cplx(1.0, 0.0));
        return wave;
      end
      TAP_PILOT_E: begin
        code_lead = geometry.code_half_spacing;
      end
      TAP_PILOT_L: begin
        code_lead = -geometry.code_half_spacing;
      end
      TAP_PILOT_SE: subc_lead = subc_lead + geometry.subc_half_spacing;
      TAP_PILOT_SL: subc_lead = subc_lead - geometry.subc_half_spacing;
      TAP_QMBOC_P: begin
        wave.count   = 2;
        wave.term[0] = make_term(CODE_PILOT, 1, 0.0, subc_lead, cplx(0.0, real'(geometry.qmboc_weight_boc11)));
        wave.term[1] = make_term(CODE_PILOT, 6, 0.0, subc_lead, cplx(real'(geometry.qmboc_weight_boc61), 0.0));
        return wave;
      end
      default: ;
    endcase
    wave.term[0] = make_term(CODE_PILOT, 1, code_lead, subc_lead, cplx(0.0, 1.0));
    return wave;
  endfunction

  // Received signal relative to the replica prompt. The replica leads the
  // signal by code_error chips, so the signal leads the replica by -code_error.
  function automatic wave_t signal_wave(int component_mask, real code_error, int data_symbol, int secondary_chip);
    wave_t wave;
    wave.count = 0;
    if (component_mask[0]) begin
      wave.term[wave.count] =
          make_term(CODE_DATA, 1, -code_error, -code_error, cplx(AMP_DATA * real'(data_symbol), 0.0));
      wave.count++;
    end
    if (component_mask[1]) begin
      wave.term[wave.count] =
          make_term(CODE_PILOT, 1, -code_error, -code_error, cplx(0.0, AMP_PILOT_BOC11 * real'(secondary_chip)));
      wave.count++;
    end
    return wave;
  endfunction

  function automatic wave_t signal_wave_boc61(real code_error, int secondary_chip);
    wave_t wave;
    wave.count = 1;
    wave.term[0] =
        make_term(CODE_PILOT, 6, -code_error, -code_error, cplx(AMP_PILOT_BOC61 * real'(secondary_chip), 0.0));
    return wave;
  endfunction

  // Noiseless tap means per unit amplitude and sample
  function automatic void tap_means(input tap_geometry_t geometry, input real code_error, input int data_symbol,
                                    input int secondary_chip, input bit with_boc61, output cplx_t mean[NUM_TAPS]);
    wave_t signal = signal_wave(3, code_error, data_symbol, secondary_chip);
    wave_t boc61 = signal_wave_boc61(code_error, secondary_chip);
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      wave_t replica = tap_wave(tap, geometry);
      mean[tap] = wave_corr(signal, replica);
      if (with_boc61) mean[tap] = cadd(mean[tap], wave_corr(boc61, replica));
    end
  endfunction

  // Tap noise covariance per unit noise power and sample
  function automatic void tap_covariance(input tap_geometry_t geometry, output cplx_t cov[NUM_TAPS][NUM_TAPS]);
    for (int i = 0; i < NUM_TAPS; i++) begin
      for (int j = 0; j < NUM_TAPS; j++) begin
        cov[i][j] = wave_corr(tap_wave(j, geometry), tap_wave(i, geometry));
      end
    end
  endfunction

  // Lower Cholesky factor of a Hermitian matrix
  function automatic void cholesky(input cplx_t cov[NUM_TAPS][NUM_TAPS], output cplx_t factor[NUM_TAPS][NUM_TAPS]);
    cplx_t sum;
    real   diag;
    for (int i = 0; i < NUM_TAPS; i++) for (int j = 0; j < NUM_TAPS; j++) factor[i][j] = cplx(0.0, 0.0);
    for (int j = 0; j < NUM_TAPS; j++) begin
      diag = cov[j][j].re;
      for (int k = 0; k < j; k++) diag -= factor[j][k].re * factor[j][k].re + factor[j][k].im * factor[j][k].im;
      // Keep a near-singular pivot positive
      if (diag < 1e-12) diag = 1e-12;
      factor[j][j] = cplx($sqrt(diag), 0.0);
      for (int i = j + 1; i < NUM_TAPS; i++) begin
        sum = cov[i][j];
        for (int k = 0; k < j; k++) sum = cadd(sum, cscale(cmul_conj(factor[i][k], factor[j][k]), -1.0));
        factor[i][j] = cscale(sum, 1.0 / factor[j][j].re);
      end
    end
  endfunction

  // Dirichlet sum of unit phasors, normalized: mean of exp(j(phase + step*k))
  function automatic cplx_t phasor_mean(real phase, real step, int count);
    real gain;
    real center = phase + step * real'(count - 1) / 2.0;
    if (count <= 0) return cplx(0.0, 0.0);
    if (abs_real(step) < 1e-9) gain = 1.0;
    else gain = $sin(step * real'(count) / 2.0) / ($sin(step / 2.0) * real'(count));
    return cplx(gain * $cos(center), gain * $sin(center));
  endfunction

  // One channel as the lanes see it: true signal and replica
  class kg_loop_channel;
    int                              index;
    kg_loop_rng                      rng;

    // True signal
    bit                              present;
    real                             cn0_dbhz;
    longint                          origin;
    real                             carrier_phase0;
    real                             doppler_hz;
    real                             doppler_rate;
    real                             doppler_jerk;
    real                             code_phase0;
    int                              secondary_start;
    bit                              secondary               [SECONDARY_LEN];
    longint unsigned                 symbol_key;

    // Replica
    bit                              active;
    gen_t                            gen;
    longint                          segment_start;
    longint                          carr_phase;
    int                              carr_rate;
    longint                          code_phase;
    int unsigned                     code_rate;
    int                              subc_ofs;
    int                              subc_ofs_before;
    longint                          subc_change;
    int                              replica_secondary_start;
    bit                              sub_dump;
    logic            [SPACING_W-1:0] code_spacing;
    logic            [SPACING_W-1:0] subc_spacing;

    // Open interval
    longint                          interval_start;
    cplx_t                           phasor_sum;
    real                             code_error_sum;
    longint                          next_epoch;

    function new(int channel_index, longint unsigned seed);
      index = channel_index;
      rng = new(seed ^ (64'h5851_F42D_4C95_7F2D * longint'(channel_index) + 64'h5851_F42D_4C95_7F2D));
      present = 1'b1;
      cn0_dbhz = 45.0;
      origin = 0;
      carrier_phase0 = 0.0;
      doppler_hz = 0.0;
      doppler_rate = 0.0;
      doppler_jerk = 0.0;
      code_phase0 = 0.0;
      secondary_start = 0;
      for (int i = 0; i < SECONDARY_LEN; i++) secondary[i] = rng.coin();
      symbol_key = rng.next64();
      active = 1'b0;
      gen = '0;
      sub_dump = 1'b1;
    endfunction

    // True carrier phase in cycles of Doppler at sample n
    function real true_carrier(longint n);
      real t = real'(n - origin) / SAMPLE_RATE;
      return carrier_phase0 + doppler_hz * t + doppler_rate * t * t / 2.0 + doppler_jerk * t * t * t / 6.0;
    endfunction

    function real true_doppler(longint n);
      real t = real'(n - origin) / SAMPLE_RATE;
      return doppler_hz + doppler_rate * t + doppler_jerk * t * t / 2.0;
    endfunction

    // True code phase in chips, unwrapped, at sample n
    function real true_code(longint n);
      real t = real'(n - origin) / SAMPLE_RATE;
      return code_phase0 + CHIP_RATE_HZ * t + (true_carrier(n) - carrier_phase0) * (CHIP_RATE_HZ / CARRIER_HZ);
    endfunction

    function int true_code_period(longint n);
      return int'($floor(true_code(n) / real'(PRIMARY_LEN)));
    endfunction

    function int true_secondary_index(longint n);
      int period = true_code_period(n) + secondary_start;
      return ((period % SECONDARY_LEN) + SECONDARY_LEN) % SECONDARY_LEN;
    endfunction

    function int true_secondary_chip(longint n);
      int period = true_code_period(n) + secondary_start;
      period = ((period % SECONDARY_LEN) + SECONDARY_LEN) % SECONDARY_LEN;
      return secondary[period] ? -1 : 1;
    endfunction

    function int true_symbol(longint n);
      longint unsigned mix = symbol_key ^ (longint'(true_code_period(n)) * 64'h9E37_79B9_7F4A_7C15);
      mix = (mix ^ (mix >> 29)) * 64'hBF58_476D_1CE4_E5B9;
      return mix[40] ? -1 : 1;
    endfunction

    // Replica phases used for sample n
    function longint replica_carr(longint n);
      return carr_phase + longint'(carr_rate) * (n - segment_start);
    endfunction

    function longint replica_code(longint n);
      return code_phase + longint'(code_rate) * (n - segment_start);
    endfunction

    function real replica_code_chips(longint n);
      longint phase = replica_code(n);
      return real'(phase >>> 32) + real'(phase & 64'hFFFF_FFFF) / TWO_POW_32;
    endfunction

    function real replica_carr_cycles(longint n);
      longint phase = replica_carr(n);
      return real'(phase >>> 32) + real'(phase & 64'hFFFF_FFFF) / TWO_POW_32;
    endfunction

    function real code_error(longint n);
      return replica_code_chips(n) - true_code(n);
    endfunction

    // Carrier error as the taps see it, in cycles: signal minus replica
    function real carrier_error(longint n);
      return true_carrier(n) - replica_carr_cycles(n);
    endfunction

    function int replica_ms(longint n);
      longint chips = replica_code(n) >>> 32;
      return int'((chips / CHIPS_PER_MS_L) % MS_PER_CODE_L);
    endfunction

    function int replica_secondary_index(longint n);
      longint chips = replica_code(n) >>> 32;
      longint period = chips / PRIMARY_LEN_L + longint'(replica_secondary_start);
      return int'(((period % SECONDARY_LEN_L) + SECONDARY_LEN_L) % SECONDARY_LEN_L);
    endfunction

    function int replica_chip(longint n);
      longint chips = replica_code(n) >>> 32;
      return int'(chips % PRIMARY_LEN_L);
    endfunction

    // First sample after 'after' whose code phase crosses a dump boundary
    function longint find_next_epoch(longint after);
      longint boundary = sub_dump ? longint'(CHIPS_PER_MS) << 32 : longint'(PRIMARY_LEN) << 32;
      longint phase = replica_code(after);
      longint target = (phase / boundary + 1) * boundary;
      longint steps = (target - phase + longint'(code_rate) - 1) / longint'(code_rate);
      return after + steps;
    endfunction

    // Add samples [segment_start, end_sample) to the open interval
    function void accumulate(longint end_sample);
      longint count = end_sample - segment_start;
      real    first_error;
      real    last_error;
      real    step;
      if (count <= 0) return;
      first_error = 2.0 * PI * carrier_error(segment_start);
      last_error = first_error + 2.0 * PI * ((true_carrier(end_sample - 1) - true_carrier(segment_start)) -
                                             real'(carr_rate) * real'(count - 1) / TWO_POW_32);
      step = (count > 1) ? (last_error - first_error) / real'(count - 1) : 0.0;
      phasor_sum = cadd(phasor_sum, cscale(phasor_mean(first_error, step, int'(count)), real'(count)));
      code_error_sum += real'(count) * 0.5 * (code_error(segment_start) + code_error(end_sample - 1));
    endfunction

    // Move the replica to a new segment at sample n
    function void begin_segment(longint n);
      accumulate(n);
      carr_phase = replica_carr(n);
      code_phase = replica_code(n);
      segment_start = n;
    endfunction

    function void open_interval(longint n);
      interval_start = n;
      phasor_sum = cplx(0.0, 0.0);
      code_error_sum = 0.0;
    endfunction

    // Start the replica at sample n with the given state
    function void start_replica(longint n, gen_t new_gen, longint code_q32, longint carr_q32, int new_carr_rate,
                                int unsigned new_code_rate, int secondary_index, bit new_sub_dump);
      active = 1'b1;
      gen = new_gen;
      segment_start = n;
      carr_phase = carr_q32;
      code_phase = code_q32;
      carr_rate = new_carr_rate;
      code_rate = new_code_rate;
      subc_ofs = 0;
      subc_ofs_before = 0;
      subc_change = n;
      sub_dump = new_sub_dump;
      replica_secondary_start = secondary_index - int'((code_q32 >>> 32) / PRIMARY_LEN_L);
      open_interval(n);
      next_epoch = find_next_epoch(n);
    endfunction

    function void set_rates(longint n, int new_carr_rate, int unsigned new_code_rate);
      begin_segment(n);
      carr_rate  = new_carr_rate;
      code_rate  = new_code_rate;
      next_epoch = find_next_epoch(n);
    endfunction

    // Mean code error and carrier phasor over [interval_start, n)
    function void close_interval(input longint n, output longint count, output real mean_code_error,
                                 output cplx_t carrier);
      begin_segment(n);
      count = n - interval_start;
      mean_code_error = (count > 0) ? code_error_sum / real'(count) : 0.0;
      carrier = (count > 0) ? cscale(phasor_sum, 1.0 / real'(count)) : cplx(0.0, 0.0);
      open_interval(n);
    endfunction
  endclass

  // Loop engine reference, one channel: the integer part after the
  // discriminators, driven by the record's pll_disc, dll_disc and cn0
  localparam real CORDIC_GAIN = 1.6467602581210656;
  localparam int AID_FACTOR = 2788940;
  localparam int PLL_AVERAGE_START = 8192;
  localparam int PLL_LOCK_AVERAGE = 4096;
  localparam int FLL_LOCK_AVERAGE = 910;
  localparam int PULL_IN_LIMIT = 1000;
  localparam int CN0_SLOPE = 1541;
  localparam int CN0_OFFSET_1MS = 7178;
  localparam int CN0_OFFSET_10MS = 4618;

  function automatic longint wrap56(longint value);
    return (value <<< 8) >>> 8;
  endfunction

  function automatic int fold_angle(int value);
    int wrapped = (value + 16384) % 32768;
    if (wrapped < 0) wrapped += 32768;
    return wrapped - 16384;
  endfunction

  function automatic int log2_table(int index);
    return int'($floor(1024.0 * $ln(1.0 + real'(index) / 64.0) / $ln(2.0) + 0.5));
  endfunction

  function automatic int log2q(longint unsigned value);
    int lead = 0;
    int fraction;
    if (value == 0) return 0;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) begin
        lead = bit_index;
        break;
      end
    end
    if (lead >= 6) fraction = int'((value >> (lead - 6)) & 64'h3F);
    else fraction = int'((value << (6 - lead)) & 64'h3F);
    return 1024 * lead + log2_table(fraction);
  endfunction

  function automatic int aid(int carr_rate);
    return int'((longint'(carr_rate) * longint'(AID_FACTOR)) >>> 32);
  endfunction

  localparam int HOST_WINDOW = SAMPLE_RATE_HZ / 1000 - 64;

  // Sync states as the loop specification numbers them
  localparam int SYNC_COLLECT = 0;
  localparam int SYNC_WAIT = 1;
  localparam int SYNC_FOUND = 2;
  localparam int SYNC_DONE = 3;

  // Dump facts beyond the discriminators
  typedef struct {
    longint sample;
    int             sec_idx;
    bit             sec_chip;
    int             coherent_disc;
    int             apply_delay;
    bit             sync_enable;
    int             sync_signs;
    int             pullin_dumps;
    int             pullin_shift;
    int             pullin_dll_shift;
    int             pullin_sll_shift;
    int             channel;
  } loop_dump_facts_t;

  // Expected outputs of one live dump
  typedef struct {
    int           fll_disc;
    loop_update_t update;
    longint       apply_sample;
    bit           symbol;
    int           soft_symbol;
    bit           loss;
    longint       epoch_sample;
    bit           stream;
    bit           request;
    sync_req_t    sync_request;
    bit           coherent_run;
    bit           synced_before;
    bit           polarity_before;
  } loop_expect_t;

  // Coherent epochs and sign count as the engine reads its settings
  function automatic int epochs_of(int setting);
    if (setting == 0) return 1;
    if (setting > 10) return 10;
    return setting;
  endfunction

  function automatic int signs_of(int setting);
    if (setting == 0 || setting > 128) return 128;
    return setting;
  endfunction

  class kg_loop_ref_channel;
    bit              active;
    gen_t            gen;
    loop_cfg_t       cfg;
    longint          acc_freq;
    longint          acc_accel;
    int unsigned     code_base;
    track_state_e    state;
    bit              sub_dump;
    bit              polarity;
    bit              prev_valid;
    int              prev_disc;
    int              count_pll;
    int              pll_average;
    int              fll_average;
    int              count_fll;
    int              count_code;
    bit              pll_lock;
    bit              fll_lock;
    bit              code_lock;
    bit              cn0_started;
    longint unsigned mean_mag;
    longint unsigned mean_dev;
    longint unsigned previous_mag;
    int              symbol_sum;
    int              symbol_count;
    int              live_dumps;
    int              subc_ofs;
    int              side_count;
    secondary_code_t sec_code;
    int              sync_state;
    int              sync_count;
    int              sync_start;
    bit              sync_signs     [SYNC_MAX_SIGNS];
    int              sync_offset;
    bit              sync_polarity;
    int              coherent_count;
    int              carr_rate_held;
    longint          epoch_sample;
    int              host_carr;
    int unsigned     host_code;
    int              next_carr;
    int unsigned     next_code;
    longint          next_sample;
    bit              next_valid;

    function new();
      active = 1'b0;
      gen = '0;
    endfunction

    function void init(loop_cmd_t command);
      active = 1'b1;
      gen = command.gen;
      cfg = command.cfg;
      acc_freq = wrap56(longint'(command.carr_rate) <<< 24);
      acc_accel = 0;
      code_base = command.code_rate - int'(aid(command.carr_rate));
      state = TRACK_PULL_IN;
      sub_dump = 1'b1;
      polarity = 1'b0;
      prev_valid = 1'b0;
      prev_disc = 0;
      count_pll = 0;
      pll_average = PLL_AVERAGE_START;
      fll_average = 0;
      count_fll = 0;
      count_code = 0;
      pll_lock = 1'b0;
      fll_lock = 1'b0;
      code_lock = 1'b0;
      cn0_started = 1'b0;
      mean_mag = 0;
      mean_dev = 0;
      previous_mag = 0;
      symbol_sum = 0;
      symbol_count = 0;
      live_dumps = 0;
      subc_ofs = 0;
      side_count = 0;
      sec_code = command.sec_code;
      sync_state = SYNC_COLLECT;
      sync_count = 0;
      sync_start = 0;
      foreach (sync_signs[i]) sync_signs[i] = 1'b0;
      sync_offset = 0;
      sync_polarity = 1'b0;
      coherent_count = 0;
      carr_rate_held = command.carr_rate;
      epoch_sample = longint'(command.start_sample);
      host_carr = command.carr_rate;
      host_code = command.code_rate;
      next_carr = 0;
      next_code = 0;
      next_sample = 0;
      next_valid = 1'b0;
    endfunction

    // Sync result: 0 stale, 1 found, 2 failed
    function int sync_result(sync_result_t result);
      if (!(active && result.gen == gen) || sync_state != SYNC_WAIT) return 0;
      if (result.found) begin
        sync_state = SYNC_FOUND;
        sync_offset = int'(result.offset);
        sync_polarity = result.polarity;
        return 1;
      end
      sync_state = SYNC_COLLECT;
      sync_count = 0;
      return 2;
    endfunction

    function void command(loop_cmd_t item);
      case (item.kind)
        LOOP_ITEM_INIT: init(item);
        LOOP_ITEM_SETTINGS: begin
          if (active && item.gen == gen) begin
            if (item.cfg.coherent_epochs != cfg.coherent_epochs) begin
              coherent_count = 0;
              acc_accel = 0;
            end
            cfg = item.cfg;
          end
        end
        LOOP_ITEM_RATES: begin
          if (active && item.gen == gen) begin
            next_carr   = item.carr_rate;
            next_code   = item.code_rate;
            next_sample = longint'(item.start_sample);
            next_valid  = 1'b1;
          end
        end
        LOOP_ITEM_STOP: begin
          gen = item.gen;
          active = 1'b0;
        end
        default: ;
      endcase
    endfunction

    function bit is_live(gen_t dump_gen);
      return active && dump_gen == gen;
    endfunction

    // Detector step with the flag hysteresis
    function void detector(bit good, inout int count, inout bit flag);
      int limit = (cfg.lock_count == 0) ? 1 : int'(cfg.lock_count);
      count = good ? ((count + 1 > limit) ? limit : count + 1) : ((count - 1 < 0) ? 0 : count - 1);
      if (count == limit) flag = 1'b1;
      else if (count == 0) flag = 1'b0;
    endfunction

    // C/N0 filters on the model's own magnitude
    function int cn0_step(longint unsigned magnitude);
      longint difference;
      longint deviation;
      int     value;
      if (!cn0_started) begin
        mean_mag = magnitude;
        mean_dev = magnitude >> 2;
        cn0_started = 1'b1;
      end else begin
        difference = longint'(magnitude) - longint'(mean_mag);
        deviation  = longint'(magnitude) - longint'(previous_mag);
        deviation  = (deviation < 0) ? -deviation : deviation;
        mean_mag   = longint'(mean_mag) + (difference >>> 4);
        mean_dev   = longint'(mean_dev) + ((deviation - longint'(mean_dev)) >>> 4);
      end
      previous_mag = magnitude;
      value = ((log2q(mean_mag) - log2q(mean_dev)) * CN0_SLOPE) >>> 10;
      value += sub_dump ? CN0_OFFSET_1MS : CN0_OFFSET_10MS;
      return (value < 0) ? 0 : (value > 65535) ? 65535 : value;
    endfunction

    // One live dump; pll, dll and cn0 are the record's values
    function loop_expect_t live_dump(int pll_disc, int dll_disc, int sll_disc, int record_cn0, bit epoch, int data_i,
                                     int prompt_i, bit sec_chip, loop_dump_facts_t facts);
      loop_expect_t predicted;
      int           fll_disc;
      bit           fll_on;
      longint       m2;
      longint       m3;
      longint       p1;
      int           widen;
      longint       p2;
      longint       p3;
      int           carr_rate;
      int           dll_term;
      int           dll_widen;
      int           sll_widen;
      bit           switching;
      int           signed_data;
      longint       offset;
      int           limit;
      bit           stepped;
      int           average_shift;
      bit           synced;
      int           epochs;
      bit           pll_run;
      bit           stream;
      bit           hold;
      int           loop_error;
      longint       base_apply;
      longint       host_lead;
      bit           host_due;
      int           force_carr;
      int unsigned  force_code;
      track_state_e state_before;
      bit           sub_dump_before;
      bit           collect;
      bit           continuing;
      bit           full;
      int           base_count;
      int           sync_before;
      bit           apply;

      live_dumps++;
      state_before = state;
      sub_dump_before = sub_dump;
      fll_disc = prev_valid ? fold_angle(pll_disc - prev_disc) : 0;
      fll_on = (state == TRACK_PULL_IN);

      // Mode of the carrier loop
      synced = (sync_state == SYNC_DONE);
      epochs = synced ? epochs_of(int'(cfg.coherent_epochs)) : 1;
      pll_run = !synced || (coherent_count + 1 >= epochs);
      stream = cfg.stream_mode;
      hold = stream || !pll_run;
      loop_error = synced ? facts.coherent_disc : pll_disc;
      m2 = sub_dump ? 1 : 10 * epochs;
      m3 = m2 * m2;
      predicted.coherent_run = synced && pll_run;
      predicted.synced_before = synced;
      predicted.polarity_before = polarity;
      predicted.stream = stream;

      // Host rates due by the next dump
      base_apply = facts.sample + longint'(facts.apply_delay);
      host_lead = next_sample - base_apply;
      host_due = next_valid && host_lead < longint'(HOST_WINDOW);
      force_carr = host_due ? next_carr : host_carr;
      force_code = host_due ? next_code : host_code;
      predicted.apply_sample = (stream && host_due && host_lead > 0) ? next_sample : base_apply;

      // Carrier filter
      widen = (state == TRACK_PULL_IN && live_dumps <= facts.pullin_dumps) ? facts.pullin_shift : 0;
      p1 = longint'(loop_error) * longint'(cfg.pll_k1) * (64'sd1 <<< widen);
      p2 = longint'(loop_error) * longint'(cfg.pll_k2) * m2 * (64'sd1 <<< (2 * widen));
      p3 = longint'(loop_error) * longint'(cfg.pll_k3) * m3 * (64'sd1 <<< (3 * widen));
      if (fll_on) begin
        p2 += longint'(fll_disc) * longint'(cfg.fll_k1) * 256 * (64'sd1 <<< widen);
        p3 += longint'(fll_disc) * longint'(cfg.fll_k2) * 256 * (64'sd1 <<< (2 * widen));
      end
      if (hold) begin
        carr_rate = stream ? force_carr : carr_rate_held;
      end else begin
        acc_accel = wrap56(acc_accel + p3);
        acc_freq  = wrap56(acc_freq + p2 + (acc_accel >>> 7));
        carr_rate = int'((acc_freq + (p1 <<< 8) + (64'sd1 <<< 23)) >>> 24);
      end

      // Code filter, widened through pull-in
      dll_widen = (state == TRACK_PULL_IN) ? facts.pullin_dll_shift : 0;
      dll_term = int'(((longint'(dll_disc) * longint'(cfg.dll_k1)) >>> 18) <<< dll_widen);
      predicted.update.code_rate = stream ? force_code : code_base + int'(aid(carr_rate)) + dll_term;
      predicted.update.carr_rate = carr_rate;
      if (stream) begin
        acc_freq  = wrap56(longint'(force_carr) <<< 24);
        acc_accel = 0;
        code_base = force_code - int'(aid(carr_rate));
        if (host_due) next_valid = 1'b0;
      end
      host_carr = carr_rate;
      host_code = predicted.update.code_rate;
      carr_rate_held = carr_rate;

      // Detectors, with a short average on 10 ms dumps
      average_shift = sub_dump ? 4 : 1;
      pll_average = pll_average + (((pll_disc < 0 ? -pll_disc : pll_disc) - pll_average) >>> average_shift);
      detector(pll_average <= PLL_LOCK_AVERAGE, count_pll, pll_lock);
      if (prev_valid) begin
        fll_average = fll_average + ((fll_disc - fll_average) >>> average_shift);
        detector(fll_average <= FLL_LOCK_AVERAGE && fll_average >= -FLL_LOCK_AVERAGE, count_fll, fll_lock);
      end
      detector(record_cn0 >= int'(cfg.cn0_lock_min), count_code, code_lock);
      prev_valid = 1'b1;
      prev_disc  = pll_disc;
      if (sub_dump && !hold) prev_disc = pll_disc - int'((p1 * SAMPLES_PER_MS) >>> 32);

      // Soft symbol under the current mode
      signed_data = polarity ? -data_i : data_i;
      predicted.symbol = 1'b0;
      predicted.soft_symbol = 0;
      if (!sub_dump) begin
        if (epoch) begin
          predicted.symbol = 1'b1;
          predicted.soft_symbol = signed_data;
        end
      end else begin
        symbol_sum += signed_data;
        symbol_count = (symbol_count >= 15) ? 15 : symbol_count + 1;
        if (epoch && symbol_count == 10) begin
          predicted.symbol = 1'b1;
          predicted.soft_symbol = symbol_sum;
        end
      end
      if (epoch) begin
        symbol_sum   = 0;
        symbol_count = 0;
      end

      // Subcarrier loop and side-peak recovery
      stepped = 1'b0;
      sll_widen = (state == TRACK_PULL_IN && sub_dump) ? facts.pullin_sll_shift : 0;
      offset = longint'(subc_ofs) +
          ((longint'(sll_disc) * longint'(cfg.sll_k1) * (sub_dump ? 1 : 10) * (64'sd1 <<< sll_widen)) >>> 4);
      if (!stream) subc_ofs = int'(offset);
      limit = (cfg.lock_count == 0) ? 1 : int'(cfg.lock_count);
      if (!stream && (subc_ofs > 32'sh4000_0000 || subc_ofs < -32'sh4000_0000)) begin
        if (side_count + 1 >= limit) begin
          subc_ofs   = subc_ofs + 32'sh8000_0000;
          stepped    = 1'b1;
          side_count = 0;
        end else side_count++;
      end else side_count = 0;

      // Mode and loss of lock
      predicted.loss = 1'b0;
      switching = 1'b0;
      case (state)
        TRACK_PULL_IN: begin
          if (pll_lock && fll_lock && code_lock && epoch) begin
            state = TRACK_LOCKED;
            switching = 1'b1;
          end else if (live_dumps == PULL_IN_LIMIT) begin
            state = TRACK_LOST;
            predicted.loss = 1'b1;
          end
        end
        TRACK_LOCKED: begin
          if (!code_lock || (!pll_lock && !fll_lock)) begin
            state = TRACK_LOST;
            predicted.loss = 1'b1;
          end
        end
        default: ;
      endcase
      if (switching) begin
        sub_dump   = 1'b0;
        prev_valid = 1'b0;
        rescale();
        polarity = (prompt_i < 0) ^ sec_chip;
      end
      if (stepped) polarity = !polarity;

      // Sign collection and sync results
      sync_before = sync_state;
      collect = sync_state == SYNC_COLLECT && state_before == TRACK_LOCKED && !sub_dump_before && epoch &&
          facts.sync_enable && pll_lock;
      continuing = sync_count != 0 && facts.sec_idx == (sync_start + sync_count) % SECONDARY_LEN;
      full = 1'b0;
      if (collect) begin
        base_count = continuing ? sync_count : 0;
        if (!continuing) begin
          foreach (sync_signs[i]) sync_signs[i] = 1'b0;
          sync_start = facts.sec_idx;
        end
        sync_signs[base_count] = (prompt_i >= 0);
        sync_count = base_count + 1;
        if (sync_count == signs_of(facts.sync_signs)) begin
          sync_state = SYNC_WAIT;
          full = 1'b1;
        end
      end else if (sync_state == SYNC_COLLECT) begin
        sync_count = 0;
      end
      apply = 1'b0;
      predicted.request = 1'b0;
      if (predicted.loss || (stepped && sync_before != SYNC_DONE)) begin
        sync_state = SYNC_COLLECT;
        sync_count = 0;
      end else if (sync_before == SYNC_FOUND) begin
        sync_state = SYNC_DONE;
        apply = 1'b1;
      end else begin
        predicted.request = full;
      end
      if (predicted.request) begin
        predicted.sync_request = '0;
        predicted.sync_request.channel = channel_t'(facts.channel);
        predicted.sync_request.gen = gen;
        predicted.sync_request.sec_code = sec_code;
        predicted.sync_request.count = SYNC_COUNT_W'(sync_count);
        predicted.sync_request.start_idx = SEC_IDX_W'(sync_start);
        for (int i = 0; i < SYNC_MAX_SIGNS; i++) predicted.sync_request.signs[i] = sync_signs[i];
      end
      if (apply) polarity = sync_polarity;
      if (apply && epochs_of(int'(cfg.coherent_epochs)) != 1) acc_accel = 0;
      coherent_count = (predicted.loss || stepped) ? 0 : ((synced && !pll_run) ? coherent_count + 1 : 0);
      if (epoch) epoch_sample = facts.sample;
      predicted.epoch_sample = epoch_sample;

      predicted.fll_disc = fll_disc;
      predicted.update.subc_ofs = subc_ofs;
      predicted.update.sec_adjust = apply ? SEC_IDX_W'(sync_offset) : '0;
      predicted.update.sub_dump = sub_dump;
      predicted.update.status.cn0 = CN0_W'(record_cn0);
      predicted.update.status.state = state;
      predicted.update.status.pll_lock = pll_lock;
      predicted.update.status.fll_lock = fll_lock;
      predicted.update.status.code_lock = code_lock;
      predicted.update.status.sec_sync = (sync_state == SYNC_DONE);
      predicted.update.status.polarity = polarity;
      return predicted;
    endfunction

    // Filters carried into 10 ms dumps
    function void rescale();
      longint unsigned limit36 = (64'd1 << 36) - 1;
      mean_mag = mean_mag * 10;
      mean_dev = (mean_dev << 1) + mean_dev + (mean_dev >> 3) + (mean_dev >> 5);
      previous_mag = previous_mag * 10;
      if (mean_mag > limit36) mean_mag = limit36;
      if (mean_dev > limit36) mean_dev = limit36;
      if (previous_mag > limit36) previous_mag = limit36;
    endfunction
  endclass

  // Pull-in of one channel in floating point, from the specified carrier filter and lock detectors
  class kg_pullin_model;
    loop_cfg_t cfg;
    real       cn0_hz;
    int        apply_delay;

    function new(loop_cfg_t cfg, real cn0_dbhz, int apply_delay);
      this.cfg = cfg;
      this.cn0_hz = $pow(10.0, cn0_dbhz / 10.0);
      this.apply_delay = apply_delay;
    endfunction

    // Samples from the start to the first dump with PLL lock, or -1 within the limit
    function longint lock_samples(real phase_error, int first_interval, int limit_dumps, kg_loop_rng rng);
      real    phase = phase_error;
      longint acc_freq = 0;
      longint acc_accel = 0;
      longint rate_old = 0;
      longint rate_new = 0;
      longint elapsed = 0;
      int     prev = 0;
      bit     prev_valid = 1'b0;
      int     pll_average = 8192;
      int     pll_count = 0;
      bit     pll_lock = 1'b0;
      int     limit = (cfg.lock_count == 0) ? 1 : int'(cfg.lock_count);
      for (int k = 0; k < limit_dumps; k++) begin
        int     count = (k == 0) ? first_interval : SAMPLES_PER_MS;
        int     early = (k == 0) ? 0 : apply_delay;
        real    step_old = -real'(rate_old) / TWO_POW_32;
        real    step_new = -real'(rate_new) / TWO_POW_32;
        real    amplitude = $sqrt(2.0 * cn0_hz * real'(count) / SAMPLE_RATE);
        real    mid;
        real    re;
        real    im;
        int     e;
        int     e_f;
        longint p1;

        // Interval at the old rate for the apply delay, then at the new one
        mid = phase + step_old * real'(early) + step_new * real'(count - early) / 2.0;
        phase = phase + step_old * real'(early) + step_new * real'(count - early);
        re = amplitude * $cos(2.0 * PI * mid) + rng.normal();
        im = amplitude * $sin(2.0 * PI * mid) + rng.normal();
        e = fold_angle(int'($atan2(im, re) / (2.0 * PI) * 65536.0));
        e_f = prev_valid ? fold_angle(e - prev) : 0;

        // Carrier filter with the FLL terms of pull-in
        p1 = longint'(e) * longint'(cfg.pll_k1);
        acc_accel += longint'(e) * longint'(cfg.pll_k3) + longint'(e_f) * longint'(cfg.fll_k2) * 256;
        acc_freq += longint'(e) * longint'(cfg.pll_k2) + longint'(e_f) * longint'(cfg.fll_k1) * 256 + (acc_accel >>> 7);
        rate_old = rate_new;
        rate_new = (acc_freq + (p1 <<< 8) + (64'sd1 <<< 23)) >>> 24;

        // PLL lock detector
        pll_average = pll_average + (((e < 0 ? -e : e) - pll_average) >>> 4);
        step_detector(pll_average <= 4096, limit, pll_count, pll_lock);
        prev = e - int'((p1 * SAMPLES_PER_MS) >>> 32);
        prev_valid = 1'b1;
        elapsed += count;
        if (pll_lock) return elapsed;
      end
      return -1;
    endfunction

    static function void step_detector(bit good, int limit, ref int count, ref bit flag);
      count = good ? ((count >= limit) ? limit : count + 1) : ((count == 0) ? 0 : count - 1);
      if (count == limit) flag = 1'b1;
      else if (count == 0) flag = 1'b0;
    endfunction
  endclass

endpackage
