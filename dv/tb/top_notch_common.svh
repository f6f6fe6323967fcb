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
real notch_prompt_sum[MAX_CHANNELS];
int notch_prompt_count[MAX_CHANNELS];
int notch_state[MAX_CHANNELS];
real notch_cn0_last[MAX_CHANNELS];
bit notch_was_lost[MAX_CHANNELS];
bit notch_was_locked[MAX_CHANNELS];

// Prompt of every dump, for the long runs' own C/N0 figures
typedef struct {
  longint first;
  longint sample;
  real i;
  real q;
  bit chip;
  int cn0;
  int state;
  bit pll_lock;
  bit fll_lock;
} notch_dump_t;

notch_dump_t notch_dumps[MAX_CHANNELS][$];
int notch_probes[$];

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
    foreach (notch_prompt_sum[c]) begin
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
    begin
      automatic notch_dump_t dump;
      dump.sample = longint'({record.sample_hi, record.sample_lo});
      dump.first = (notch_dumps[c].size() > 0) ? notch_dumps[c][$].sample : -1;
      dump.i = real'($signed(record.pilot_i));
      dump.q = real'($signed(record.pilot_q));
      dump.chip = record.sec_chip;
      dump.cn0 = int'(record.cn0);
      dump.state = int'(record.track_state);
      dump.pll_lock = record.flags[FLAG_PLL_LOCK];
      dump.fll_lock = record.flags[FLAG_FLL_LOCK];
      notch_dumps[c].push_back(dump);
    end
    if (notch_window_open) begin
      notch_prompt_sum[c] += $sqrt(real'(record.pilot_i) ** 2 + real'(record.pilot_q) ** 2);
      notch_prompt_count[c]++;
    end
  end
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
  string columns[5];
  value = 0.0;
  if (file == 0) return 1'b0;
  while ($fgets(line, file)) begin
    if (line.len() == 0 || line[0] == "#") continue;

    // Read the figures as words, because a column that does not apply to the build holds nan
    if ($sscanf(line, "%s %s %s %s %s %s %s", build, name, columns[0], columns[1], columns[2], columns[3],
                columns[4]) != 7)
      continue;
    if (build == BUILD_NAME && name == case_name) begin
      automatic string word = notch_off ? columns[0] : (REAL_IF_INPUT ? columns[3] : columns[1]);
      value = word.atoreal();
      $fclose(file);
      return 1'b1;
    end
  end
  $fclose(file);
  return 1'b0;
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

// Long runs. Probe channels on codes that no satellite sends give the noise of the PLL tap. They are started with
// a C/N0 lock threshold that noise never reaches, so that they stay in pull-in on 1 ms dumps and never lose lock
// before their NOTCH_PULL_IN_DUMPS dump
localparam int NOTCH_PROBE_CN0_MIN = 60 * 256;
localparam int NOTCH_PULL_IN_DUMPS = 1000;
localparam int NOTCH_AFTER_LOCK_MS = 20;

typedef struct {
  int count;
  longint length;
  bit mixed;
  real mean;
  real variance;
  real power;
} notch_prompt_t;

typedef struct {
  real loss;
  real sigma;
  real signal_db;
  real noise_db;
  real snr_before;
  real snr_after;
} notch_loss_t;

// Start a channel on each satellite and the probes on unused codes, all measured every millisecond
task automatic notch_start_probed(int satellites[$], int antenna, int probes);
  longint n;
  int used[$];
  foreach (satellites[i]) begin
    used.push_back(env.generator.satellites[satellites[i]].pilot_w);
    used.push_back(env.generator.satellites[satellites[i]].data_w);
  end
  notch_start(0, satellites, antenna);
  for (int p = 0; p < probes; p++) begin
    automatic int c = satellites.size() + p;
    automatic int pilot_w;
    automatic int data_w;
    do pilot_w = env.random.range(1, 5121); while (pilot_w inside {used});
    used.push_back(pilot_w);
    do data_w = env.random.range(1, 5121); while (data_w inside {used});
    used.push_back(data_w);
    env.read_sample(n);
    env.start_channel(c, antenna, n + 2000, env.random.range(0, PRIMARY_LEN - 1), 0,
                      env.random.range(0, SECONDARY_LEN - 1),
                      int'(real'(env.random.range(-4000, 4000)) * 4294967296.0 / real'(SAMPLE_RATE_HZ)), data_w,
                      env.random.range(1, PRIMARY_N), pilot_w, env.random.range(1, PRIMARY_N),
                      env.random.range(1, 1803), env.random.range(1, SECONDARY_N), 32, 32, 10, NOTCH_PROBE_CN0_MIN);
    notch_probes.push_back(c);
  end
  $display("[%0d] %0d channels and %0d probes on antenna %0d", env.cycle, satellites.size(), probes, antenna);
endtask

// Run until every channel is locked, then past the carrier transient of the switch to 10 ms dumps
task automatic notch_lock_wait(int limit_ms, longint start_n);
  bit all_locked;
  for (int ms = 0; ms < limit_ms; ms += 5) begin
    notch_run(5, ms < 20, "lock");
    all_locked = 1'b1;
    foreach (notch_channels[i]) all_locked &= notch_was_locked[notch_channels[i]];
    if (all_locked) break;
  end
  foreach (notch_channels[i]) begin
    automatic int c = notch_channels[i];
    env.check(notch_was_locked[c], $sformatf("channel %0d locked before the interference", c));
    foreach (notch_dumps[c][k]) begin
      if (notch_dumps[c][k].state == TRACK_LOCKED) begin
        $display("[%0d] channel %0d locked %.1f ms after the start", env.cycle, c,
                 real'(notch_dumps[c][k].sample - start_n) / real'(NOTCH_MS));
        break;
      end
    end
  end
  notch_run(NOTCH_AFTER_LOCK_MS, 1'b0, "after lock");
endtask

// Run on from the onset of the interference at on_n until the notch and the loops have settled
task automatic notch_settle(longint on_n, int settle_ms);
  longint n;
  env.read_sample(n);
  if (on_n + settle_ms * NOTCH_MS > n)
    notch_run(int'((on_n + settle_ms * NOTCH_MS - n + NOTCH_MS - 1) / NOTCH_MS), 1'b0, "settle");
endtask

// A span of samples in one or two windows, the second empty when its end is not after its start
typedef struct {
  longint from_n[2];
  longint to_n[2];
} notch_span_t;

function automatic notch_span_t notch_span(longint from_n, longint to_n, longint again_from = 0,
                                           longint again_to = 0);
  notch_span_t span;
  span.from_n = '{from_n, again_from};
  span.to_n   = '{to_n, again_to};
  return span;
endfunction

function automatic bit notch_in_span(notch_span_t span, notch_dump_t dump);
  foreach (span.from_n[w]) begin
    if (span.to_n[w] > span.from_n[w] && dump.first >= span.from_n[w] && dump.sample <= span.to_n[w]) return 1'b1;
  end
  return 1'b0;
endfunction

// Signal of a channel's prompt over its dumps inside a span, from the in-phase mean with the secondary code taken
// off. The power is the squared mean less the part that its noise adds
function automatic notch_prompt_t notch_prompt(int channel, notch_span_t span);
  notch_prompt_t prompt;
  real sum = 0.0;
  real squares = 0.0;
  prompt.count = 0;
  prompt.length = 0;
  prompt.mixed = 1'b0;
  foreach (notch_dumps[channel][k]) begin
    automatic notch_dump_t dump = notch_dumps[channel][k];
    automatic real x = dump.chip ? -dump.i : dump.i;
    if (!notch_in_span(span, dump)) continue;
    if (prompt.count > 0 && (dump.sample - dump.first - prompt.length > prompt.length / 100 ||
                             prompt.length - dump.sample + dump.first > prompt.length / 100))
      prompt.mixed = 1'b1;
    if (prompt.count == 0) prompt.length = dump.sample - dump.first;
    sum += x;
    squares += x * x;
    prompt.count++;
  end
  if (prompt.count < 2) return prompt;
  prompt.mean = sum / real'(prompt.count);
  prompt.variance = (squares - sum * prompt.mean) / real'(prompt.count - 1);
  prompt.power = prompt.mean ** 2 - prompt.variance / real'(prompt.count);
  return prompt;
endfunction

// Noise of the PLL tap per rail, pooled over the probes' dumps inside a span
function automatic void notch_noise(notch_span_t span, output real variance, output int freedom);
  real squares = 0.0;
  freedom = 0;
  foreach (notch_probes[p]) begin
    automatic int c = notch_probes[p];
    automatic real sum_i = 0.0;
    automatic real sum_q = 0.0;
    automatic real squares_i = 0.0;
    automatic real squares_q = 0.0;
    automatic int count = 0;
    foreach (notch_dumps[c][k]) begin
      automatic notch_dump_t dump = notch_dumps[c][k];
      if (!notch_in_span(span, dump)) continue;
      sum_i += dump.i;
      sum_q += dump.q;
      squares_i += dump.i * dump.i;
      squares_q += dump.q * dump.q;
      count++;
    end
    if (count < 2) continue;
    squares += squares_i - sum_i * sum_i / real'(count) + squares_q - sum_q * sum_q / real'(count);
    freedom += 2 * (count - 1);
  end
  variance = (freedom > 0) ? squares / real'(freedom) : 0.0;
endfunction

// Loss of post-correlation SNR between two spans, with its standard deviation from the spans' own statistics
function automatic notch_loss_t notch_loss(int channel, notch_span_t clean_span, notch_span_t jammed_span);
  notch_loss_t result;
  notch_prompt_t clean = notch_prompt(channel, clean_span);
  notch_prompt_t jammed = notch_prompt(channel, jammed_span);
  real noise_before;
  real noise_after;
  int freedom_before;
  int freedom_after;
  real spread;
  notch_noise(clean_span, noise_before, freedom_before);
  notch_noise(jammed_span, noise_after, freedom_after);
  result.snr_before = (noise_before > 0.0) ? clean.power / noise_before : 0.0;
  result.snr_after = (noise_after > 0.0) ? jammed.power / noise_after : 0.0;
  result.noise_db = (noise_before > 0.0 && noise_after > 0.0) ? 10.0 * $log10(noise_after / noise_before) : 0.0;
  if (result.snr_before <= 0.0 || freedom_before == 0 || freedom_after == 0) begin
    result.loss  = 0.0;
    result.sigma = 99.0;
    return result;
  end

  // A signal lost in its own noise counts as 99 dB
  result.loss = (result.snr_after > 0.0) ? 10.0 * $log10(result.snr_before / result.snr_after) : 99.0;
  result.signal_db = (jammed.power > 0.0) ? 10.0 * $log10(jammed.power / clean.power) : -99.0;
  spread = 2.0 / real'(freedom_before) + 2.0 / real'(freedom_after);
  spread += 4.0 * clean.variance / (real'(clean.count) * clean.power);
  if (jammed.power > 0.0) spread += 4.0 * jammed.variance / (real'(jammed.count) * jammed.power);
  result.sigma = 10.0 / $ln(10.0) * $sqrt(spread);
  return result;
endfunction

function automatic longint notch_round_ms(longint samples);
  return (samples + NOTCH_MS / 2) / NOTCH_MS;
endfunction

// C/N0 from the signal of a channel's dumps of a length in samples and the probes' noise of 1 ms dumps, which grows
// with the length of the dump
function automatic real notch_snr_cn0(real snr, longint length);
  real scaled = snr * real'(NOTCH_MS) / real'(length);
  return (snr > 0.0 && length > 0) ? 10.0 * $log10(scaled * real'(SAMPLE_RATE_HZ) / (2.0 * real'(length))) : 0.0;
endfunction

// Shorten the window with the interference so that the probes end the second baseline well inside their pull-in
function automatic int notch_probe_limit(longint start_n, longint now_n, int rest_ms, int after_ms);
  int limit = NOTCH_PULL_IN_DUMPS - 20 - int'((now_n - start_n) / NOTCH_MS) - rest_ms;
  return (after_ms > limit) ? limit : after_ms;
endfunction

// Length of the window with the interference: the signal's share of the spread falls with the window, so it is
// longer by the model's amplitude loss, for both windows to add the same spread
function automatic int notch_after_ms(real figure_db, int before_ms, int limit_ms);
  int ms = int'($ceil(real'(before_ms) * 10.0 ** (figure_db / 20.0)));
  if (ms < before_ms) ms = before_ms;
  return (ms > limit_ms) ? limit_ms : ms;
endfunction

// Print the probes' noise and each channel's signal over blocks of a span, against the first block
function automatic void notch_trace(longint from_n, longint to_n, int block_ms);
  real noise_first;
  real signal_first[MAX_CHANNELS];
  $display("[%0d] trace of %0d ms blocks from sample %0d", env.cycle, block_ms, from_n);
  for (longint n = from_n; n + block_ms * NOTCH_MS <= to_n; n += block_ms * NOTCH_MS) begin
    automatic notch_span_t block = notch_span(n, n + block_ms * NOTCH_MS);
    automatic real noise;
    automatic int freedom;
    automatic string line;
    notch_noise(block, noise, freedom);
    if (n == from_n) noise_first = noise;
    line = $sformatf("  %5.0f ms: noise %6.2f dB, signal", real'(n - from_n) / real'(NOTCH_MS),
                     10.0 * $log10(noise / noise_first));
    foreach (notch_channels[i]) begin
      automatic int c = notch_channels[i];
      automatic notch_prompt_t prompt = notch_prompt(c, block);
      if (n == from_n) signal_first[c] = prompt.power;
      line = {line, (prompt.power > 0.0 && signal_first[c] > 0.0) ? $sformatf(
              " %6.2f", 10.0 * $log10(prompt.power / signal_first[c])) : "   lost"};
    end
    $display("%s dB", line);
  end
endfunction

// Remove every interferer from a sample on, stop the pulses and turn the blanker off again
task automatic notch_quiet(longint off_n);
  logic [31:0] value;
  foreach (env.generator.interferers[j]) begin
    if (env.generator.interferers[j].off_sample < 0)
      env.generator.interferers[j].off_sample = off_n + env.antenna_offset[0];
  end
  env.generator.pulse_period = 0;
  env.read("FE_CTRL", value, 0);
  value[env.shift("FE_CTRL_BLANK_ENABLE")] = 1'b0;
  env.write("FE_CTRL", value, 0);
  $display("[%0d] interference off from sample %0d", env.cycle, off_n);
endtask

// Second baseline after the interference, so that the baseline's centre falls on the interference window's and a
// slow drift of the channels cancels
task automatic notch_second_baseline(int baseline_ms, int settle_ms, output longint again_from,
                                     output longint again_to);
  longint n;
  env.read_sample(n);
  notch_quiet(n + 200);
  notch_settle(n + 200, settle_ms);
  env.read_sample(again_from);
  notch_run(baseline_ms, 1'b0, "second baseline");
  env.read_sample(again_to);
endtask

// Judge the channels after the interference: with the notch in auto each keeps its lock and loses C/N0 to within
// 1 dB of the model, and with it off each loses its lock or more than 10 dB. Both spans are measured alike, with
// the signal from the channel's own prompt and the noise from the probes
function automatic void notch_loss_check(string case_name, bit notch_off, notch_span_t clean_span, longint on_n,
                                         notch_span_t jammed_span);
  real figure;
  bit found = notch_model_figure(case_name, notch_off, figure);
  bit twice = clean_span.to_n[1] > clean_span.from_n[1];
  notch_span_t first = notch_span(clean_span.from_n[0], clean_span.to_n[0]);
  notch_span_t second = twice ? notch_span(clean_span.from_n[1], clean_span.to_n[1]) :
      notch_span(clean_span.from_n[0] + (clean_span.to_n[0] - clean_span.from_n[0]) / 2, clean_span.to_n[0]);
  real noise_parts[2];
  int freedom_parts[2];
  env.check(found, $sformatf("model figure of %s %s in dv/tests/cases/notch_cn0.txt", BUILD_NAME, case_name));
  if (!twice) first.to_n[0] = second.from_n[0];
  notch_trace(clean_span.from_n[0], jammed_span.to_n[0] > clean_span.to_n[1] ? jammed_span.to_n[0] :
              clean_span.to_n[1], REAL_IF_INPUT ? 40 : 20);
  notch_noise(first, noise_parts[0], freedom_parts[0]);
  notch_noise(second, noise_parts[1], freedom_parts[1]);
  $display("[%0d] probe noise: %.4g and %.4g per rail in the %s baselines, %.2f dB apart, %0d and %0d %s", env.cycle,
           noise_parts[0], noise_parts[1], twice ? "first and second" : "halves of the",
           10.0 * $log10(noise_parts[1] / noise_parts[0]), freedom_parts[0], freedom_parts[1], "degrees of freedom");
  foreach (notch_channels[i]) begin
    automatic int c = notch_channels[i];
    automatic notch_loss_t loss = notch_loss(c, clean_span, jammed_span);
    automatic notch_loss_t drift = notch_loss(c, first, second);
    automatic notch_prompt_t clean = notch_prompt(c, clean_span);
    automatic notch_prompt_t jammed = notch_prompt(c, jammed_span);
    automatic longint lost_n = -1;
    foreach (notch_dumps[c][k]) begin
      if (notch_dumps[c][k].sample >= on_n && notch_dumps[c][k].state == TRACK_LOST) begin
        lost_n = notch_dumps[c][k].sample;
        break;
      end
    end
    env.check(!clean.mixed && !jammed.mixed && notch_round_ms(clean.length) == notch_round_ms(jammed.length),
              $sformatf("channel %0d on dumps of %0d and %0d samples in the windows", c, clean.length, jammed.length));
    $display("[%0d] channel %0d: %0d and %0d dumps, C/N0 %.2f and %.2f dB-Hz, signal %.2f dB, noise %.2f dB",
             env.cycle, c, clean.count, jammed.count, notch_snr_cn0(loss.snr_before, clean.length),
             notch_snr_cn0(loss.snr_after, jammed.length), loss.signal_db, loss.noise_db);
    $display("[%0d] channel %0d: loss %.2f dB, model %.2f dB, spread %.2f dB RMS, baselines %.2f dB apart (%s)",
             env.cycle, c, loss.loss, figure, loss.sigma, drift.loss, $sformatf("%.2f RMS", drift.sigma));
    if (lost_n >= 0)
      $display("[%0d] channel %0d: loses lock at sample %0d, %.1f ms after the onset", env.cycle, c, lost_n,
               real'(lost_n - on_n) / real'(NOTCH_MS));
    else $display("[%0d] channel %0d: keeps lock, state %0d", env.cycle, c, notch_state[c]);
    if (notch_off)
      env.check(lost_n >= 0 || loss.loss > 10.0, $sformatf(
                "channel %0d without the notch: lost %0d, C/N0 loss %.2f dB", c, lost_n >= 0, loss.loss));
    else begin
      env.check(lost_n < 0 && notch_state[c] == TRACK_LOCKED, $sformatf("channel %0d still locked", c));
      if (found)
        env.check(loss.loss < figure + 1.0 && loss.loss > figure - 1.0, $sformatf(
                  "channel %0d C/N0 loss %.2f dB within 1 dB of the model's %.2f dB", c, loss.loss, figure));
    end
  end
endfunction
