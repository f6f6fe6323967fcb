// Channel NCO reference model

typedef struct {
  int unsigned frac;
  int chip;
  int ms;
  int sec;
} kg_code_state_t;

typedef struct {
  longint apply;
  int carr_rate;
  int unsigned code_rate;
  bit sub_dump;
  chan_status_t status;
} kg_rate_step_t;

localparam longint KG_FRAC_ONE = 64'd1 << 32;

typedef struct {
  int gen;
  longint dump;
  longint apply;
  longint effect;
  int carr_rate;
  int unsigned code_rate;
  int subc_ofs;
} kg_observed_update_t;

// Loop updates as the lanes' update port took them, filled by the update watch
class kg_update_log;
  static kg_observed_update_t entries[MAX_CHANNELS][$];
  static int late;

  static function void clear();
    for (int c = 0; c < MAX_CHANNELS; c++) entries[c].delete();
  endfunction

  static function void add(int channel, kg_observed_update_t update);
    entries[channel].push_back(update);
    if (update.effect != update.apply) late++;
  endfunction

  // Drop every entry of another generation, which the lane discards
  static function void keep_generation(int channel, int gen);
    kg_observed_update_t kept[$];
    for (int i = 0; i < entries[channel].size(); i++) begin
      if (entries[channel][i].gen == gen) kept.push_back(entries[channel][i]);
    end
    entries[channel] = kept;
  endfunction

  // Return the index of the update for the dump at a sample, or -1
  static function int find_dump(int channel, int gen, longint dump);
    for (int i = entries[channel].size() - 1; i >= 0; i--) begin
      if (entries[channel][i].gen == gen && entries[channel][i].dump == dump) return i;
    end
    return -1;
  endfunction
endclass

class kg_channel_model;
  int channel;
  int gen;
  int antenna;
  int code_spacing;
  int subc_spacing;
  bit data_chips[];
  bit pilot_chips[];
  bit secondary_chips[];

  longint ref_sample;
  longint ref_code;
  int ref_sec;
  int carr_rate0;
  int unsigned code_rate0;
  longint start_sample;
  bit start_known;
  kg_rate_step_t steps[$];
  longint last_dump;
  longint move_sample;
  int move_antenna;
  longint sec_apply;
  int sec_offset;

  function new(int channel);
    this.channel = channel;
    start_known  = 1'b0;
    move_sample  = -1;
    sec_apply    = -1;
  endfunction

  // Record a START as the host gave it
  function void start(int gen, int antenna, longint ref_sample, int ref_chip, int unsigned ref_frac, int ref_sec,
                      int carr_rate, int data_w, int data_p, int pilot_w, int pilot_p, int secondary_w, int secondary_p,
                      int code_spacing, int subc_spacing);
    this.gen = gen;
    this.antenna = antenna;
    this.ref_sample = ref_sample;
    this.ref_code = longint'(ref_chip) * KG_FRAC_ONE + longint'(ref_frac);
    this.ref_sec = ref_sec;
    this.carr_rate0 = carr_rate;
    this.code_rate0 = handoff_code_rate(carr_rate);
    this.code_spacing = code_spacing;
    this.subc_spacing = subc_spacing;
    kg_weil_code::fill(1'b0, data_w, data_p, data_chips);
    kg_weil_code::fill(1'b0, pilot_w, pilot_p, pilot_chips);
    kg_weil_code::fill(1'b1, secondary_w, secondary_p, secondary_chips);
    kg_update_log::keep_generation(channel, gen);
    start_known = 1'b0;
    steps.delete();
    last_dump = -1;
    move_sample = -1;
    sec_apply = -1;
  endfunction

  // A synchronizer result adds an offset to the secondary index after its apply sample
  function void adjust_secondary(longint apply, int offset);
    sec_apply  = apply;
    sec_offset = offset;
  endfunction

  // A MOVE takes the channel to another antenna from a sample on, with the NCO untouched
  function void move(longint sample, int antenna);
    move_sample  = sample;
    move_antenna = antenna;
  endfunction

  function int antenna_at(longint s);
    return (move_sample >= 0 && s >= move_sample) ? move_antenna : antenna;
  endfunction

  static function int unsigned handoff_code_rate(int carr_rate);
    longint quotient = longint'(carr_rate) / 1540;
    if ((longint'(carr_rate) % 1540) != 0 && carr_rate < 0) quotient -= 1;
    return int'(longint'(CODE_RATE_NOMINAL) + quotient);
  endfunction

  function void set_start(longint sample);
    start_sample = sample;
    start_known  = 1'b1;
  endfunction

  // A live dump at sample s gives an update applied at s + delay
  function void add_update(longint apply, int carr_rate, int unsigned code_rate, bit sub_dump, chan_status_t status);
    kg_rate_step_t step;
    step.apply = apply;
    step.carr_rate = carr_rate;
    step.code_rate = code_rate;
    step.sub_dump = sub_dump;
    step.status = status;
    steps.push_back(step);
  endfunction

  // Return the last step in force at sample s, or -1 for the START state
  function int step_at(longint s);
    int found = -1;
    foreach (steps[i]) if (steps[i].apply <= s) found = i;
    return found;
  endfunction

  function int carr_rate_at(longint s);
    int i = step_at(s);
    return (i < 0) ? carr_rate0 : steps[i].carr_rate;
  endfunction

  function int unsigned code_rate_at(longint s);
    int i = step_at(s);
    return (i < 0) ? code_rate0 : steps[i].code_rate;
  endfunction

  function bit sub_dump_at(longint s);
    int i = step_at(s);
    return (i < 0) ? 1'b1 : steps[i].sub_dump;
  endfunction

  function chan_status_t status_at(longint s);
    int i = step_at(s);
    return (i < 0) ? chan_status_t'('0) : steps[i].status;
  endfunction

  // Subcarrier offset used for sample s, from the last observed update applied by then (0 after a START)
  function int subc_ofs_at(longint s);
    for (int i = kg_update_log::entries[channel].size() - 1; i >= 0; i--) begin
      kg_observed_update_t update = kg_update_log::entries[channel][i];
      if (update.gen == gen && update.effect <= s) return update.subc_ofs;
    end
    return 0;
  endfunction

  // Code phase used for sample s, in 2^-32 chip from chip 0 of the reference period
  function longint code_phase(longint s);
    longint phase = ref_code + (s - ref_sample) * longint'(code_rate0);
    longint previous = longint'(code_rate0);
    foreach (steps[i]) begin
      if (s > steps[i].apply) phase += (longint'(steps[i].code_rate) - previous) * (s - steps[i].apply);
      previous = longint'(steps[i].code_rate);
    end
    return phase;
  endfunction

  function kg_code_state_t code_state(longint s);
    kg_code_state_t state;
    longint phase = code_phase(s);
    longint whole = kg_b1c_satellite::floor_div(phase, KG_FRAC_ONE);
    longint periods = kg_b1c_satellite::floor_div(whole, PRIMARY_LEN);
    state.frac = int'(phase - whole * KG_FRAC_ONE);
    state.chip = int'(whole - periods * PRIMARY_LEN);
    state.ms = state.chip / CHIPS_PER_MS;
    state.sec = int'((longint'(ref_sec) + periods) -
                     kg_b1c_satellite::floor_div(longint'(ref_sec) + periods, SECONDARY_LEN) * SECONDARY_LEN);
    if (sec_apply >= 0 && s > sec_apply) state.sec = (state.sec + sec_offset) % SECONDARY_LEN;
    return state;
  endfunction

  // Carrier {cycles, phase} used for sample s, wrapping at 2^64
  function longint carrier(longint s);
    longint phase = (s - start_sample) * longint'(carr_rate0);
    longint previous = longint'(carr_rate0);
    foreach (steps[i]) begin
      if (s > steps[i].apply) phase += (longint'(steps[i].carr_rate) - previous) * (s - steps[i].apply);
      previous = longint'(steps[i].carr_rate);
    end
    return phase;
  endfunction

  // Find the start sample from a carrier phase seen at a sample, given the updates applied before it
  function bit solve_start(longint sample, longint observed);
    longint rest = 0;
    longint previous = longint'(carr_rate0);
    longint first_segment;
    if (carr_rate0 == 0) return 1'b0;
    foreach (steps[i]) begin
      if (sample > steps[i].apply) rest += (longint'(steps[i].carr_rate) - previous) * (sample - steps[i].apply);
      previous = longint'(steps[i].carr_rate);
    end
    first_segment = observed - rest;
    if ((first_segment % longint'(carr_rate0)) != 0) return 1'b0;
    set_start(sample - first_segment / longint'(carr_rate0));
    return 1'b1;
  endfunction

  // Return the first sample after `after` that starts a new interval
  function longint next_dump(longint after);
    longint s = after;
    forever begin
      longint phase = code_phase(s);
      longint whole = kg_b1c_satellite::floor_div(phase, KG_FRAC_ONE);
      longint size = sub_dump_at(s) ? CHIPS_PER_MS : PRIMARY_LEN;
      longint boundary = (kg_b1c_satellite::floor_div(whole, size) + 1) * size;
      longint rate = longint'(code_rate_at(s));
      longint steps_needed = (boundary * KG_FRAC_ONE - phase + rate - 1) / rate;
      longint candidate = s + steps_needed;
      longint change = -1;
      foreach (steps[i]) if (steps[i].apply > s && (change < 0 || steps[i].apply < change)) change = steps[i].apply;
      // A rate change before the crossing moves the crossing, so restart from it
      if (change >= 0 && change < candidate) begin
        s = change;
        continue;
      end
      return candidate;
    end
  endfunction
endclass
