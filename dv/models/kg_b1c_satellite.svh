// One B1C satellite signal

typedef struct {
  real    code_chips;
  longint period;
  int     chip;
  real    chip_fraction;
  int     ms;
  int     secondary_index;
  bit     secondary_chip;
  bit     symbol;
  real    carrier_cycles;
  real    doppler_hz;
  real    code_rate_hz;
} kg_truth_t;

localparam real KG_CHIP_RATE_HZ = 1.023e6;
localparam real KG_CARRIER_PER_CHIP = 1540.0;
localparam real KG_TWO_PI = 6.283185307179586;

class kg_b1c_satellite;
  string name;
  int data_w;
  int data_p;
  int pilot_w;
  int pilot_p;
  int secondary_w;
  int secondary_p;
  bit data_chips[];
  bit pilot_chips[];
  bit secondary_chips[];

  real cn0_dbhz;
  real doppler_hz;
  real doppler_rate_hz_s;
  real code_phase0;
  real carrier_phase0;
  longint unsigned symbol_seed;
  real data_gain;
  real pilot_gain;
  real amplitude;

  function new(string name, int data_w, int data_p, int pilot_w, int pilot_p, int secondary_w, int secondary_p);
    this.name = name;
    this.data_w = data_w;
    this.data_p = data_p;
    this.pilot_w = pilot_w;
    this.pilot_p = pilot_p;
    this.secondary_w = secondary_w;
    this.secondary_p = secondary_p;
    kg_weil_code::fill(1'b0, data_w, data_p, data_chips);
    kg_weil_code::fill(1'b0, pilot_w, pilot_p, pilot_chips);
    kg_weil_code::fill(1'b1, secondary_w, secondary_p, secondary_chips);
    cn0_dbhz = 45.0;
    doppler_hz = 0.0;
    doppler_rate_hz_s = 0.0;
    code_phase0 = 0.0;
    carrier_phase0 = 0.0;
    symbol_seed = 64'd1;
    data_gain = 1.0;
    pilot_gain = 1.0;
    set_cn0(45.0);
  endfunction

  // Set C/N0 against a one-sided noise density of 1
  function void set_cn0(real dbhz);
    cn0_dbhz  = dbhz;
    amplitude = $sqrt(10.0 ** (dbhz / 10.0));
  endfunction

  function bit symbol(longint period);
    return kg_hash_bit(symbol_seed, period);
  endfunction

  // Code phase follows the carrier (carrier-aided code Doppler)
  function real code_phase(real t);
    return code_phase0 + KG_CHIP_RATE_HZ * t + (doppler_hz * t + 0.5 * doppler_rate_hz_s * t * t) / KG_CARRIER_PER_CHIP;
  endfunction

  function real carrier_phase(real t);
    return carrier_phase0 + doppler_hz * t + 0.5 * doppler_rate_hz_s * t * t;
  endfunction

  function kg_truth_t truth(real t);
    kg_truth_t result;
    longint whole;
    longint secondary_period;
    result.code_chips = code_phase(t);
    whole = longint'($floor(result.code_chips));
    result.chip_fraction = result.code_chips - real'(whole);
    result.period = floor_div(whole, PRIMARY_LEN);
    result.chip = int'(whole - result.period * PRIMARY_LEN);
    result.ms = result.chip / CHIPS_PER_MS;
    secondary_period = floor_div(result.period, SECONDARY_LEN);
    result.secondary_index = int'(result.period - secondary_period * SECONDARY_LEN);
    result.secondary_chip = secondary_chips[result.secondary_index];
    result.symbol = symbol(result.period);
    result.carrier_cycles = carrier_phase(t);
    result.doppler_hz = doppler_hz + doppler_rate_hz_s * t;
    result.code_rate_hz = KG_CHIP_RATE_HZ + result.doppler_hz / KG_CARRIER_PER_CHIP;
    return result;
  endfunction

  // Return the complex baseband signal, data on I and pilot BOC(1,1) on Q
  function void baseband(real t, output real i, output real q);
    real chips = code_phase(t);
    longint whole = longint'($floor(chips));
    real fraction = chips - real'(whole);
    longint period = floor_div(whole, PRIMARY_LEN);
    int chip = int'(whole - period * PRIMARY_LEN);
    int secondary_index = int'(period - floor_div(period, SECONDARY_LEN) * SECONDARY_LEN);
    real data_sign = data_chips[chip] ^ symbol(period) ? -1.0 : 1.0;
    real pilot_sign = pilot_chips[chip] ^ secondary_chips[secondary_index] ? -1.0 : 1.0;
    real boc11 = fraction < 0.5 ? 1.0 : -1.0;
    real boc61 = (int'($floor(fraction * 12.0)) % 2) == 0 ? 1.0 : -1.0;
    real base_i;
    real base_q;
    real angle;

    base_i = data_gain * 0.5 * data_sign * boc11 + pilot_gain * $sqrt(1.0 / 11.0) * pilot_sign * boc61;
    base_q = pilot_gain * $sqrt(29.0 / 44.0) * pilot_sign * boc11;

    // Rotate by the carrier
    angle = KG_TWO_PI * (carrier_phase(t) - $floor(carrier_phase(t)));
    i = amplitude * (base_i * $cos(angle) - base_q * $sin(angle));
    q = amplitude * (base_i * $sin(angle) + base_q * $cos(angle));
  endfunction

  static function longint floor_div(longint value, longint divisor);
    longint quotient = value / divisor;
    if ((value % divisor) != 0 && value < 0) quotient -= 1;
    return quotient;
  endfunction
endclass
