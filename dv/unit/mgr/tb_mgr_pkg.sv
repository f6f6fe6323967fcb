// Channel manager testbench helpers

package tb_mgr_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  localparam int START_MARGIN = 512;
  localparam int MOVE_MIN_AHEAD = 64;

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

endpackage
