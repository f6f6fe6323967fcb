// Channel manager testbench helpers

package tb_mgr_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  localparam int MOVE_MIN_AHEAD = 64;
  localparam int START_LOAD_CYCLES = 128;
  localparam int FETCH_LOAD_CYCLES = 384;
  localparam real TWO_32 = 4294967296.0;

  // Hash a seed name to an integer
  function automatic int unsigned seed_hash(string name);
    int unsigned hash;
    hash = 32'd2166136261;
    for (int k = 0; k < name.len(); k++) begin
      hash = (hash ^ int'(name[k])) * 32'd16777619;
    end
    return hash;
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint pos_mod(longint a, longint b);
    return a - floor_div(a, b) * b;
  endfunction

  // Difference of two sample numbers as a signed number, modulo 2^48
  function automatic longint sample_diff(sample_n_t a, sample_n_t b);
    sample_n_t d;
    d = a - b;
    return longint'({{(64 - SAMPLE_N_W) {d[SAMPLE_N_W-1]}}, d});
  endfunction

  // Sample a lies after b when a - b modulo 2^48 is from 1 to 2^47 - 1
  function automatic bit sample_after(sample_n_t a, sample_n_t b);
    return sample_diff(a, b) > 0;
  endfunction

  // The later of two sample numbers
  function automatic sample_n_t sample_later(sample_n_t a, sample_n_t b);
    return sample_after(a, b) ? a : b;
  endfunction

  typedef struct {
    longint unsigned code_rate;
    longint unsigned chip;
    longint unsigned frac;
    longint unsigned ms;
    longint unsigned sec;
  } phase_t;

  // Exact integer model of the handoff
  function automatic phase_t handoff_model(longint carr_rate, longint delta, longint ref_chip, longint ref_frac,
                                           longint ref_sec);
    phase_t result;
    longint code_rate;
    longint total;
    longint whole;
    code_rate = longint'(CODE_RATE_NOMINAL) + floor_div(carr_rate, 1540);
    total = (ref_chip <<< 32) + ref_frac + delta * code_rate;
    whole = total >>> 32;
    result.code_rate = longint'(code_rate);
    result.frac = longint'(total & 64'hFFFF_FFFF);
    result.chip = pos_mod(whole, longint'(PRIMARY_LEN));
    result.sec = pos_mod(ref_sec + floor_div(whole, longint'(PRIMARY_LEN)), longint'(SECONDARY_LEN));
    result.ms = result.chip / longint'(CHIPS_PER_MS);
    return result;
  endfunction

  // Floating-point check of the same phase, in chips within the 18 s period
  function automatic real handoff_real(longint carr_rate, longint delta, longint ref_chip, longint ref_frac,
                                       longint ref_sec);
    real rate;
    real phase;
    real period;
    rate = (4294967296.0 / real'(SAMPLES_PER_CHIP) + real'(carr_rate) / 1540.0) / 4294967296.0;
    period = real'(PRIMARY_LEN) * real'(SECONDARY_LEN);
    phase = real'(ref_sec) * real'(PRIMARY_LEN) + real'(ref_chip) + real'(ref_frac) / 4294967296.0 +
        real'(delta) * rate;
    while (phase < 0.0) phase = phase + period;
    while (phase >= period) phase = phase - period;
    return phase;
  endfunction

  // Carrier rate of a Doppler in fine fine_bins, 2^-32 cycle per sample
  function automatic real bin_rate_real(longint fine_bins);
    return real'(fine_bins) * 62.5 * TWO_32 / real'(SAMPLE_RATE_HZ);
  endfunction

  // Fine fine_bins of a carrier rate
  function automatic real rate_bins_real(longint rate);
    return real'(rate) * real'(SAMPLE_RATE_HZ) / (62.5 * TWO_32);
  endfunction

  // Distance between two code phases in chips, modulo the primary code
  function automatic real chip_distance(real a, real b);
    real d;
    d = a - b;
    while (d > 0.5 * PRIMARY_LEN) d = d - PRIMARY_LEN;
    while (d < -0.5 * PRIMARY_LEN) d = d + PRIMARY_LEN;
    return d;
  endfunction

  // Code phase in chips at sample s of the middle of search cell q (quarter chips) seen at n0 + frac / 256
  function automatic real result_phase_real(longint q, longint n0, longint n0_frac, longint s, longint carr_rate);
    real rate;
    real phase;
    rate  = (TWO_32 / real'(SAMPLES_PER_CHIP) + real'(carr_rate) / 1540.0) / TWO_32;
    phase = (real'(q) + 0.5) / 4.0 + (real'(s - n0) - real'(n0_frac) / 256.0) * rate;
    while (phase < 0.0) phase = phase + PRIMARY_LEN;
    while (phase >= PRIMARY_LEN) phase = phase - PRIMARY_LEN;
    return phase;
  endfunction

endpackage
