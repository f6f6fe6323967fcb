// RF front-end quantizer and gain response

class kg_quantizer;
  bit  real_if;
  real input_rms;
  real nominal_rms;
  int  nominal_code;
  real step_db;
  real response;
  real target_db;
  real applied_db;
  int  gain_code;
  real offset_levels[2];

  function new(bit real_if, real input_rms);
    this.real_if = real_if;
    this.input_rms = input_rms;
    nominal_rms = real_if ? 2.0 : 6.0;
    nominal_code = 32;
    step_db = 0.5;
    response = 1.0 / 64.0;
    target_db = 0.0;
    applied_db = 0.0;
    gain_code = nominal_code;
    offset_levels[0] = 0.0;
    offset_levels[1] = 0.0;
  endfunction

  function void set_gain_code(int code);
    gain_code = code;
    target_db = real'(code - nominal_code) * step_db;
  endfunction

  // Settle the gain once per sample (one-pole response)
  function void advance();
    applied_db += (target_db - applied_db) * response;
  endfunction

  function real scale();
    return nominal_rms / input_rms * (10.0 ** (applied_db / 20.0));
  endfunction

  // Quantize to a 4-bit code c for the odd level 2c + 1
  static function logic [3:0] code4(real value);
    int code = int'($floor(value / 2.0));
    if (code > 7) code = 7;
    if (code < -8) code = -8;
    return 4'(code);
  endfunction

  static function int level4(logic [3:0] code);
    return 2 * int'($signed(code)) + 1;
  endfunction

  // Quantize to {sign, magnitude}, sign set for negative levels and magnitude for 3
  static function logic [1:0] code2(real value);
    logic sign = value < 0.0;
    logic magnitude = (value >= 2.0) || (value < -2.0);
    return {sign, magnitude};
  endfunction

  static function int level2(logic [1:0] code);
    int size = code[0] ? 3 : 1;
    return code[1] ? -size : size;
  endfunction

  // Return the packed raw sample ({i, q} in survey, {sign, magnitude} in lite). The ADC offset is in levels and
  // comes after the gain
  function logic [7:0] quantize(real i, real q);
    real gain = scale();
    if (real_if) return {6'd0, code2(i * gain + offset_levels[0])};
    return {code4(i * gain + offset_levels[0]), code4(q * gain + offset_levels[1])};
  endfunction
endclass
