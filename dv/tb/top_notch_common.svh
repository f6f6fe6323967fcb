// Notch settings, events and channel figures

localparam int NOTCH_KIND = 5;
localparam int NOTCH_OFF = 0;
localparam int NOTCH_AUTO = 1;
localparam int NOTCH_FORCED = 2;
localparam int NOTCH_FIXED = 3;
localparam longint NOTCH_MS = SAMPLE_RATE_HZ / 1000;
localparam real NOTCH_Z_SCALE = 16384.0;

typedef struct {
  int antenna;
  int unit;
  bit notching;
  longint sample;
  longint cycle;
} notch_seen_t;

typedef struct {
  bit notching;
  bit xf_limit;
  int engage_count;
  int clip_count;
  int z_i;
  int z_q;
  real frequency_hz;
  real radius;
} notch_unit_t;

notch_seen_t notch_events[$];
int notch_other_events;
int notch_lost_events;

// Channel figures from the tracking records, summed over a window that the test opens and closes
int notch_channels[$];
bit notch_window_open;
real notch_cn0_sum[MAX_CHANNELS];
int notch_cn0_count[MAX_CHANNELS];
real notch_prompt_sum[MAX_CHANNELS];
int notch_prompt_count[MAX_CHANNELS];
int notch_state[MAX_CHANNELS];
real notch_cn0_last[MAX_CHANNELS];
bit notch_was_lost[MAX_CHANNELS];
bit notch_was_locked[MAX_CHANNELS];

function automatic real notch_wrap_hz(real f);
  real fs = real'(SAMPLE_RATE_HZ);
  while (f > fs / 2.0) f -= fs;
  while (f <= -fs / 2.0) f += fs;
  return f;
endfunction

// Frequency of a unit's zero from its status, f = atan2(q, i) fs / 2 pi
function automatic real notch_z_frequency(int z_i, int z_q);
  return $atan2(real'(z_q), real'(z_i)) * real'(SAMPLE_RATE_HZ) / KG_TWO_PI;
endfunction

// Settings of one unit; the thresholds and hold keep the specification's defaults unless given
task automatic notch_unit(int antenna, int unit, int mode, int a = 6, int step_shift = 10, int hold = 2048,
                          int on_threshold = 32768, int off_threshold = -1);
  string prefix = $sformatf("NOTCH_U%0d_", unit);
  if (off_threshold < 0) off_threshold = REAL_IF_INPUT ? 24576 : 16384;
  env.write({prefix, "THRESHOLDS"}, (on_threshold << env.shift({prefix, "THRESHOLDS_ON"})) | (off_threshold << env.shift(
            {prefix, "THRESHOLDS_OFF"})), antenna);
  env.write({prefix, "CTRL"}, (mode << env.shift({prefix, "CTRL_MODE"})) | (a << env.shift({prefix, "CTRL_A"})) | (
            step_shift << env.shift({prefix, "CTRL_STEP_SHIFT"})) | (hold << env.shift({prefix, "CTRL_HOLD"})), antenna);
  $display("[%0d] antenna %0d notch unit %0d: mode %0d, a %0d, step shift %0d, hold %0d, thresholds %0d and %0d",
           env.cycle, antenna, unit, mode, a, step_shift, hold, on_threshold, off_threshold);
endtask

task automatic notch_all_units(int antenna, int mode);
  for (int u = 0; u < NOTCH_UNITS; u++) notch_unit(antenna, u, mode);
endtask

task automatic notch_set_settle(int antenna, longint settle);
  env.write("NOTCH_SETTLE", settle[31:0], antenna);
  env.notch_settle[antenna] = settle;
endtask

task automatic notch_read_unit(int antenna, int unit, output notch_unit_t status);
  string prefix = $sformatf("NOTCH_U%0d_", unit);
  logic [31:0] value;
  env.read({prefix, "STATUS"}, value, antenna);
  status.notching = value[env.shift({prefix, "STATUS_NOTCHING"})];
  status.xf_limit = value[env.shift({prefix, "STATUS_XF_LIMIT"})];
  status.engage_count = int'(value >> env.shift({prefix, "STATUS_ENGAGE_COUNT"})) & 32'hFFFF;
  env.read({prefix, "CLIP"}, value, antenna);
  status.clip_count = int'(value >> env.shift({prefix, "CLIP_CLIP_COUNT"})) & 32'hFFFF;
  env.read({prefix, "Z"}, value, antenna);
  status.z_i = int'($signed(16'(value >> env.shift({prefix, "Z_I"}))));
  status.z_q = int'($signed(16'(value >> env.shift({prefix, "Z_Q"}))));
  status.frequency_hz = notch_z_frequency(status.z_i, status.z_q);
  status.radius = $sqrt(real'(status.z_i) ** 2 + real'(status.z_q) ** 2) / NOTCH_Z_SCALE;
endtask

task automatic notch_read_output(int antenna, output bit flag, output int gain, output int clip_count);
  logic [31:0] value;
  env.read("NOTCH_STATUS", value, antenna);
  flag = value[env.shift("NOTCH_STATUS_FLAG")];
  gain = int'(value >> env.shift("NOTCH_STATUS_GAIN")) & 32'hFF;
  clip_count = int'(value >> env.shift("NOTCH_STATUS_CLIP_COUNT")) & 32'hFFFF;
endtask

// Hardware gain loop on, with the occupancy of noise at the quantizer's nominal level (6 levels RMS per rail in
// survey, 2 in lite) over a window of 256 samples, as the floating-point model's gain loop has it
task automatic notch_agc(int antenna);
  logic [31:0] control;
  int level = REAL_IF_INPUT ? 2 : 9;
  int target = REAL_IF_INPUT ? 81 : 85;
  env.write("FE_AGC", (8 << env.shift("FE_AGC_WINDOW_LOG2")) | (level << env.shift("FE_AGC_LEVEL")) | (target << env.shift(
            "FE_AGC_TARGET")), antenna);
  env.read("FE_CTRL", control, antenna);
  control[env.shift("FE_CTRL_AGC_ENABLE")] = 1'b1;
  env.write("FE_CTRL", control, antenna);
endtask

// Add a CW on one antenna (or both with antenna -1) from receiver sample on_n
function automatic kg_interferer notch_cw(string name, real jn_db, real offset_hz, int antenna, longint on_n,
                                          longint off_n = -1);
  kg_interferer cw = new(name, jn_db, offset_hz);
  int reference = (antenna < 0) ? 0 : antenna;
  cw.phase0 = env.random.uniform();
  cw.on_sample = on_n + env.antenna_offset[reference];
  cw.off_sample = (off_n < 0) ? -1 : off_n + env.antenna_offset[reference];
  if (antenna >= 0) begin
    cw.antenna_mask[0] = antenna == 0;
    cw.antenna_mask[1] = antenna == 1;
  end
  env.generator.add_interferer(cw);
  $display("[%0d] %s: J/N %.1f dB at %.1f kHz on antenna %0d, samples %0d to %0d", env.cycle, name, jn_db,
           offset_hz / 1000.0, antenna, on_n, off_n);
  return cw;
endfunction

// Read every event in the manager's queue, keeping the notch events for the record flag's expectation
task automatic notch_poll_events();
  logic [31:0] value;
  forever begin
    int kind;
    int channel;
    int gen;
    longint sample;
    env.read("MGR_EVENTS", value);
    if (!value[env.shift("MGR_EVENTS_VALID")]) break;
    env.read("EVENT_HEAD", value);
    kind = int'(value >> env.shift("EVENT_HEAD_KIND")) & 7;
    channel = int'(value >> env.shift("EVENT_HEAD_CHANNEL")) & 32'h3F;
    gen = int'(value >> env.shift("EVENT_HEAD_GEN")) & 32'hFF;
    env.read("EVENT_N0_LO", value);
    sample = longint'(value);
    env.read("EVENT_N0_HI", value);
    sample += longint'(value[15:0]) << 32;
    if (kind == NOTCH_KIND) begin
      logic [31:0] job;
      env.read("EVENT_JOB", job);
      env.check(job == 0 && value[31:16] == 0, $sformatf("notch event: EVENT_JOB %h and EVENT_N0_HI %h read zero", job,
                                                         value));
    end
    env.write("EVENT_POP", 1);
    if (kind == NOTCH_KIND) begin
      notch_seen_t seen;
      seen.antenna = (channel >> 1) & 1;
      seen.unit = channel & 1;
      seen.notching = gen[0];
      seen.sample = sample;
      seen.cycle = env.cycle;
      notch_events.push_back(seen);
      env.notch_event(seen.antenna, seen.unit, seen.notching, seen.sample);
      env.check(channel < 4 && gen < 2, $sformatf("notch event fields: channel %0d gen %0d", channel, gen));
      $display("[%0d] notch event: antenna %0d unit %0d %s at sample %0d", env.cycle, seen.antenna, seen.unit,
               seen.notching ? "starts" : "stops", sample);
    end else begin
      notch_other_events++;
      if (kind == 2) notch_lost_events++;
      $display("[%0d] event kind %0d channel %0d gen %0d", env.cycle, kind, channel, gen);
    end
  end
endtask

// Index of the first notch event of a unit and direction at or after a sample, or -1
function automatic int notch_find(int antenna, int unit, bit notching, longint from_n = 0);
  foreach (notch_events[i]) begin
    if (notch_events[i].antenna == antenna && notch_events[i].unit == unit && notch_events[i].notching == notching &&
        notch_events[i].sample >= from_n)
      return i;
  end
  return -1;
endfunction

function automatic int notch_count(int antenna, int unit, bit notching);
  int count = 0;
  foreach (notch_events[i]) begin
    if (notch_events[i].antenna == antenna && notch_events[i].unit == unit && notch_events[i].notching == notching)
      count++;
  end
  return count;
endfunction

function automatic void notch_window(bit open);
  if (open) begin
    foreach (notch_cn0_sum[c]) begin
      notch_cn0_sum[c] = 0.0;
      notch_cn0_count[c] = 0;
      notch_prompt_sum[c] = 0.0;
      notch_prompt_count[c] = 0;
    end
  end
  notch_window_open = open;
endfunction

// Take the figures of the channels' records before the models consume them
function automatic void notch_scan();
  foreach (env.track_entries[i]) begin
    automatic track_record_t record = track_record_t'(env.track_entries[i].entry);
    automatic int c = int'(record.channel);
    if (c >= NUM_CHANNELS || record.flags[FLAG_DISCARDED]) continue;
    notch_state[c] = int'(record.track_state);
    notch_cn0_last[c] = real'(record.cn0) / 256.0;
    if (record.track_state == TRACK_LOST) notch_was_lost[c] = 1'b1;
    if (record.track_state == TRACK_LOCKED) notch_was_locked[c] = 1'b1;
    if (notch_window_open) begin
      notch_cn0_sum[c] += real'(record.cn0) / 256.0;
      notch_cn0_count[c]++;
      notch_prompt_sum[c] += $sqrt(real'(record.pilot_i) ** 2 + real'(record.pilot_q) ** 2);
      notch_prompt_count[c]++;
    end
  end
endfunction

function automatic real notch_cn0_mean(int channel);
  return notch_cn0_count[channel] > 0 ? notch_cn0_sum[channel] / real'(notch_cn0_count[channel]) : 0.0;
endfunction

function automatic real notch_prompt_mean(int channel);
  return notch_prompt_count[channel] > 0 ? notch_prompt_sum[channel] / real'(notch_prompt_count[channel]) : 0.0;
endfunction

// Run whole milliseconds: events, record figures, then the records against the channel models
task automatic notch_run(int ms, bit check_taps, string phase);
  for (int m = 1; m <= ms; m++) begin
    env.samples(NOTCH_MS);
    notch_poll_events();
    notch_scan();
    env.drain(check_taps);
    if (m % 5 == 0 || m == ms) begin
      $display("[%0d] %s, %0d of %0d ms: %0d tracking and %0d measurement records checked, %0d failed", env.cycle,
               phase, m, ms, env.track_checked, env.meas_checked, env.failed);
      foreach (notch_channels[i]) begin
        automatic int c = notch_channels[i];
        $display("  channel %0d: state %0d, C/N0 %.1f dB-Hz", c, notch_state[c], notch_cn0_last[c]);
      end
      $fflush();
    end
  end
endtask

// Bring up the top with rings, calibrated antennas and the gain loops on
task automatic notch_bring_up(string name, longint watchdog_cycles);
  logic [31:0] value;
  env.setup(name, watchdog_cycles);
  env.quiet = 1'b1;
  env.power_up();
  env.wait_codegen_ready(300_000);
  env.read("LOOP_APPLY_DELAY", value);
  env.apply_delay = int'(value[15:0]);
  env.setup_rings(4096);
  for (int a = 0; a < NUM_ANTENNAS; a++) begin
    env.calibrate(a);
    notch_agc(a);
  end

  // Give the RF gain 1 dB a code, so that the gain loop's 64 codes can bring a 30 dB interferer down to the level
  // that the floating-point model's gain loop settles at, instead of clipping it at the end of a 32 dB range
  env.u_source0.quantizer.step_db = 1.0;
  env.u_source1.quantizer.step_db = 1.0;
endtask

// Start one channel per satellite on an antenna, measured every millisecond
task automatic notch_start(int first_channel, int satellites[$], int antenna);
  longint n;
  env.read_sample(n);
  foreach (satellites[i]) begin
    env.start_on_satellite(first_channel + i, satellites[i], antenna, n + 2000);
    notch_channels.push_back(first_channel + i);
  end
  env.enable_measurements(n + 4000, SAMPLE_RATE_HZ / 1000);
endtask

// C/N0 loss of a case in the floating-point model's table, whose rows read "build case off auto notching
// auto_floor notching_floor". The lite build takes the auto_floor column, whose leader is kept at Re(z0) >= 0.5
function automatic bit notch_model_figure(string case_name, bit notch_off, output real value);
  int file = $fopen("dv/tests/cases/notch_cn0.txt", "r");
  string line;
  string build;
  string name;
  real columns[5];
  value = 0.0;
  if (file == 0) return 1'b0;
  while ($fgets(line, file)) begin
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s %s %f %f %f %f %f", build, name, columns[0], columns[1], columns[2], columns[3],
                columns[4]) != 7)
      continue;
    if (build == BUILD_NAME && name == case_name) begin
      value = notch_off ? columns[0] : (REAL_IF_INPUT ? columns[3] : columns[1]);
      $fclose(file);
      return 1'b1;
    end
  end
  $fclose(file);
  return 1'b0;
endfunction

// Compare each channel's C/N0 loss with the model's figure for the case
function automatic void notch_check_loss(string case_name, real baseline[MAX_CHANNELS], bit notch_off = 1'b0);
  real figure;
  bit found = notch_model_figure(case_name, notch_off, figure);
  env.check(found, $sformatf("model figure of %s %s in dv/tests/cases/notch_cn0.txt", BUILD_NAME, case_name));
  foreach (notch_channels[i]) begin
    automatic int c = notch_channels[i];
    automatic real loss = baseline[c] - notch_cn0_mean(c);
    $display("[%0d] channel %0d: C/N0 %.2f dB-Hz before, %.2f with the interference, loss %.2f dB, model %.2f dB",
             env.cycle, c, baseline[c], notch_cn0_mean(c), loss, figure);
    if (found && !notch_off)
      env.check(loss < figure + 1.0 && loss > figure - 1.0, $sformatf(
                "channel %0d C/N0 loss %.2f dB within 1 dB of the model's %.2f dB", c, loss, figure));
  end
endfunction

// Power of the samples sent over count samples up to receiver sample last, in level^2 per complex sample after
// the lite mix, and the power of the tones at the given frequencies, from a projection on each
function automatic void notch_input_power(int antenna, longint last, int count, real tones_hz[$], output real total,
                                          output real tone);
  real sum = 0.0;
  real project_i[$];
  real project_q[$];
  foreach (tones_hz[t]) begin
    project_i.push_back(0.0);
    project_q.push_back(0.0);
  end
  for (longint n = last - count + 1; n <= last; n++) begin
    int x_i;
    int x_q;
    kg_tap_model::decode(env.sent(antenna, n + env.antenna_offset[antenna]), n, x_i, x_q);
    sum += real'(x_i * x_i + x_q * x_q);
    foreach (tones_hz[t]) begin
      real turn = tones_hz[t] / real'(SAMPLE_RATE_HZ) * real'(n);
      real angle = KG_TWO_PI * (turn - $floor(turn));
      project_i[t] += real'(x_i) * $cos(angle) + real'(x_q) * $sin(angle);
      project_q[t] += real'(x_q) * $cos(angle) - real'(x_i) * $sin(angle);
    end
  end
  total = sum / real'(count);
  tone  = 0.0;
  foreach (tones_hz[t]) tone += (project_i[t] ** 2 + project_q[t] ** 2) / (real'(count) ** 2);
endfunction

// Gain code of the requantizer for a cascade output power in level^2, from its log rule
function automatic int notch_gain_code(real power, int level);
  longint q = longint'(16.0 * power);
  longint r = (q > 8) ? q : 8;
  int e = $clog2(r + 1) - 1;
  int l = 8 * e + int'((r >> (e - 3)) & 7);
  int g = level + 96 - l;
  return (g < 0) ? 0 : (g > 255 ? 255 : g);
endfunction

// Check the gain code against the power that the cascade passes, to within four codes (a quarter octave). The
// window is short because the input level still moves with the gain loop after a change
task automatic notch_check_gain(int antenna, real tones_hz[$], string what);
  longint n;
  real total;
  real tone;
  real passed;
  bit flag;
  int gain;
  int clips;
  int expected;
  int level = REAL_IF_INPUT ? 15 : 49;
  env.read_sample(n);
  notch_read_output(antenna, flag, gain, clips);
  notch_input_power(antenna, n - 1, 1024, tones_hz, total, tone);
  passed = total - tone;
  expected = notch_gain_code(passed, level);
  $display("[%0d] antenna %0d %s: input %.2f level^2, tones %.2f, gain code %0d, expected %0d, clip count %0d",
           env.cycle, antenna, what, total, tone, gain, expected, clips);
  env.check(gain >= expected - 4 && gain <= expected + 4, $sformatf(
            "antenna %0d %s: gain code %0d within 4 of %0d", antenna, what, gain, expected));
endtask

// Wait up to limit samples for a unit's engage at or after a sample; returns the event's index or -1
task automatic notch_wait_engage(int antenna, int unit, longint from_n, longint limit, output int index);
  longint n;
  index = notch_find(antenna, unit, 1'b1, from_n);
  forever begin
    if (index >= 0) break;
    env.read_sample(n);
    if (n > from_n + limit + NOTCH_MS / 10) break;
    env.samples(NOTCH_MS / 10);
    notch_poll_events();
    index = notch_find(antenna, unit, 1'b1, from_n);
  end
endtask

// Frequency of a unit's zero from eight readings a quarter of a tenth of a millisecond apart
task automatic notch_zero_frequency(int antenna, int unit, output real frequency_hz);
  notch_unit_t status;
  real sum_i = 0.0;
  real sum_q = 0.0;
  for (int r = 0; r < 8; r++) begin
    notch_read_unit(antenna, unit, status);
    sum_i += real'(status.z_i);
    sum_q += real'(status.z_q);
    env.samples(NOTCH_MS / 40);
  end
  frequency_hz = $atan2(sum_q, sum_i) * real'(SAMPLE_RATE_HZ) / KG_TWO_PI;
endtask

// Distance of a zero from an interferer. A lite pair's leader is kept at a real part of 0.5 and above, so it must
// sit on the tone at +d and never on the image at fs/2 - d
function automatic real notch_distance(real frequency_hz, real offset_hz);
  real error = notch_wrap_hz(frequency_hz - offset_hz);
  return (error < 0) ? -error : error;
endfunction

// Bound on the zero's frequency error: the worst mean plus four times the worst RMS error of the specification's
// performance table for the build and J/N, plus one and a half steps of the status z, whose rails are floored
function automatic real notch_frequency_bound(real jn_db);
  real step_hz = real'(SAMPLE_RATE_HZ) / (KG_TWO_PI * NOTCH_Z_SCALE);
  if (REAL_IF_INPUT) return 357.0 + 4.0 * 371.0 + 1.5 * step_hz;
  if (jn_db >= 30.0) return 12.0 + 4.0 * 40.0 + 1.5 * step_hz;
  if (jn_db >= 20.0) return 6.0 + 4.0 * 64.0 + 1.5 * step_hz;
  return 15.0 + 4.0 * 275.0 + 1.5 * step_hz;
endfunction

// A second unit that engages must sit on another frequency than the first, which it would otherwise duplicate
task automatic notch_check_second(int antenna, real bound_hz);
  real first;
  real second;
  notch_unit_t status;
  if (notch_count(antenna, 1, 1'b1) == 0) begin
    $display("[%0d] antenna %0d unit 1 never engaged", env.cycle, antenna);
    return;
  end
  notch_zero_frequency(antenna, 0, first);
  notch_zero_frequency(antenna, 1, second);
  notch_read_unit(antenna, 1, status);
  $display("[%0d] antenna %0d unit 1 engaged, zero at %.2f kHz with radius %.4f, notching %0d, unit 0 at %.2f kHz",
           env.cycle, antenna, second / 1000.0, status.radius, status.notching, first / 1000.0);
  env.check(notch_distance(second, first) > bound_hz, $sformatf(
            "antenna %0d unit 1 at %.2f kHz, away from unit 0 at %.2f kHz", antenna, second / 1000.0, first / 1000.0));
endtask
