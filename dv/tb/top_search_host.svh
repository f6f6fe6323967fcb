// Search jobs and manager events through the host registers

typedef struct {
  int tag;
  int antenna;
  bit new_snapshot;
  bit handoff;
  bit auto_assign;
  int channel;
  int pilot_w;
  int pilot_p;
  int data_w;
  int data_p;
  int secondary_w;
  int secondary_p;
  int centre_doppler;
  int coarse_bins;
  int first_block;
  int last_block;
  int noncoh_count;
  int power_shift;
  int t1;
  int t2;
} search_job_t;

typedef struct {
  bit valid;
  int kind;
  int channel;
  int gen;
  int tag;
  bit pass;
  int antenna;
  bit reacq;
  longint n0;
  int n0_frac;
  longint power[4];
  int code_phase[4];
  int doppler[4];
  longint noise_mean;
} search_event_t;

typedef struct {
  longint ref_sample;
  int ref_chip;
  int unsigned ref_frac;
  int carr_rate;
} handoff_start_t;

localparam int EVENT_RESULT = 0;
localparam int EVENT_STARTED = 1;
localparam int EVENT_LOST = 2;
localparam int EVENT_RELEASED = 3;
localparam int EVENT_NO_CHANNEL = 4;
localparam int QUARTER_CHIPS = 4 * PRIMARY_LEN;
localparam int SEARCH_BLOCKS = (QUARTER_CHIPS + NUM_HYPOTHESES - 1) / NUM_HYPOTHESES;
localparam longint SNAPSHOT_SAMPLES = longint'(QUARTER_CHIPS) * DECIMATION;

string event_names[5] = '{"RESULT", "STARTED", "LOST", "RELEASED", "NO_CHANNEL"};

// Fill a job with the codes of a generated satellite
function automatic search_job_t job_for_satellite(int satellite, int tag);
  search_job_t job;
  kg_b1c_satellite sv = env.generator.satellites[satellite];
  job = '{default: 0};
  job.tag = tag;
  job.pilot_w = sv.pilot_w;
  job.pilot_p = sv.pilot_p;
  job.data_w = sv.data_w;
  job.data_p = sv.data_p;
  job.secondary_w = sv.secondary_w;
  job.secondary_p = sv.secondary_p;
  job.coarse_bins = 3;
  job.noncoh_count = 1;
  job.new_snapshot = 1'b1;
  job.t1 = 20 * 256;
  job.t2 = 4 * 256;
  return job;
endfunction

task automatic push_job(search_job_t job);
  env.write("JOB_CTRL", (job.tag << env.shift("JOB_CTRL_TAG")) | (job.antenna << env.shift("JOB_CTRL_ANTENNA"
            )) | (32'(job.new_snapshot) << env.shift("JOB_CTRL_NEW_SNAPSHOT")) | (32'(job.handoff) << env.shift(
            "JOB_CTRL_HANDOFF")) | (32'(job.auto_assign) << env.shift("JOB_CTRL_AUTO_ASSIGN"
            )) | (job.channel << env.shift("JOB_CTRL_CHANNEL")));
  env.write("JOB_PILOT_CODE", (job.pilot_w << env.shift("JOB_PILOT_CODE_W")) | (job.pilot_p << env.shift(
            "JOB_PILOT_CODE_P")));
  env.write("JOB_DATA_CODE", (job.data_w << env.shift("JOB_DATA_CODE_W")) | (job.data_p << env.shift("JOB_DATA_CODE_P"
            )));
  env.write("JOB_SEC_CODE", (job.secondary_w << env.shift("JOB_SEC_CODE_W")) | (job.secondary_p << env.shift(
            "JOB_SEC_CODE_P")));
  env.write("JOB_DOPPLER", (32'(16'(job.centre_doppler)) << env.shift("JOB_DOPPLER_CENTRE"
            )) | (job.coarse_bins << env.shift("JOB_DOPPLER_COARSE_BINS")));
  env.write("JOB_BLOCKS", (job.first_block << env.shift("JOB_BLOCKS_FIRST")) | (job.last_block << env.shift(
            "JOB_BLOCKS_LAST")));
  env.write("JOB_SEARCH", (job.noncoh_count << env.shift("JOB_SEARCH_NONCOH_COUNT")) | (job.power_shift << env.shift(
            "JOB_SEARCH_POWER_SHIFT")));
  env.write("JOB_THRESHOLDS", (job.t1 << env.shift("JOB_THRESHOLDS_T1")) | (job.t2 << env.shift("JOB_THRESHOLDS_T2"
            )));
  env.write("JOB_PUSH", 1);
  $display("[%0d] job %0d pushed: antenna %0d pilot (%0d, %0d) centre %0d bins %0d blocks %0d to %0d handoff %0d",
           env.cycle, job.tag, job.antenna, job.pilot_w, job.pilot_p, job.centre_doppler, job.coarse_bins,
           job.first_block, job.last_block, job.handoff);
endtask

// Read the event window without popping it
task automatic read_event(output search_event_t event_seen);
  logic [31:0] value;
  event_seen = '{default: 0};
  env.read("EVENT_HEAD", value);
  event_seen.valid = value[env.shift("EVENT_HEAD_VALID")];
  if (!event_seen.valid) return;
  event_seen.kind = int'((value >> env.shift("EVENT_HEAD_KIND")) & 32'h7);
  event_seen.channel = int'((value >> env.shift("EVENT_HEAD_CHANNEL")) & 32'h3F);
  event_seen.gen = int'((value >> env.shift("EVENT_HEAD_GEN")) & 32'hFF);
  env.read("EVENT_JOB", value);
  event_seen.tag = int'((value >> env.shift("EVENT_JOB_TAG")) & 32'hFF);
  event_seen.pass = value[env.shift("EVENT_JOB_PASS")];
  event_seen.antenna = int'(value[env.shift("EVENT_JOB_ANTENNA")]);
  event_seen.reacq = value[env.shift("EVENT_JOB_REACQ")];
  env.read("EVENT_N0_LO", value);
  event_seen.n0 = longint'(value);
  env.read("EVENT_N0_HI", value);
  event_seen.n0 += longint'(value[15:0]) << 32;
  event_seen.n0_frac = int'((value >> env.shift("EVENT_N0_HI_FRAC")) & 32'hFF);
  for (int p = 0; p < 4; p++) begin
    env.read($sformatf("EVENT_PEAK%0d_POWER", p), value);
    event_seen.power[p] = longint'(value);
    env.read($sformatf("EVENT_PEAK%0d_PLACE", p), value);
    event_seen.code_phase[p] = int'(value[15:0]);
    event_seen.doppler[p] = int'($signed(value[31:16]));
  end
  env.read("EVENT_NOISE", value);
  event_seen.noise_mean = longint'(value);
endtask

task automatic pop_event();
  env.write("EVENT_POP", 1);
endtask

// Poll the event window, then read and pop the head
task automatic next_event(output search_event_t event_seen, input longint timeout_cycles);
  longint waited = 0;
  logic [31:0] value;
  event_seen = '{default: 0};
  forever begin
    env.read("MGR_EVENTS", value);
    if (value[env.shift("MGR_EVENTS_VALID")]) break;
    if (waited >= timeout_cycles) begin
      env.check(1'b0, $sformatf("an event within %0d cycles", timeout_cycles));
      return;
    end
    env.core_cycles(1000);
    waited += 1000;
  end
  read_event(event_seen);
  pop_event();
  $display("[%0d] event %s channel %0d gen %0d tag %0d pass %0d reacq %0d n0 %0d+%0d/256, noise mean %0d", env.cycle,
           event_names[event_seen.kind%5], event_seen.channel, event_seen.gen, event_seen.tag, event_seen.pass,
           event_seen.reacq, event_seen.n0, event_seen.n0_frac, event_seen.noise_mean);
  if (event_seen.kind == EVENT_RESULT) begin
    for (int p = 0; p < 4; p++) begin
      $display("  peak %0d: power %0d at q %0d d %0d", p, event_seen.power[p], event_seen.code_phase[p],
               event_seen.doppler[p]);
    end
  end
endtask

// Settings of a channel started by a handoff
// The reset gains and pull-in schedule stay when loop_defaults is set; otherwise the loops get the
// 10 Hz gains and no pull-in schedule, the settings of the tests written before the schedule
task automatic setup_handoff(bit reacquire, int lock_count = 10, int cn0_lock_min = 30 * 256, bit loop_defaults = 1'b0);
  env.write("HANDOFF_SETUP", (32 << env.shift("HANDOFF_SETUP_CODE_SPACING")) | (32 << env.shift(
            "HANDOFF_SETUP_SUBC_SPACING")));
  if (!loop_defaults) begin
    env.write("HANDOFF_LOOP_CFG0", env.loop_word(0, 10.0, 10.0, 0.5, 32));
    env.write("HANDOFF_LOOP_CFG1", env.loop_word(1, 10.0, 10.0, 0.5, 32));
    env.write("HANDOFF_LOOP_CFG2", env.loop_word(2, 10.0, 10.0, 0.5, 32));
    env.write("HANDOFF_LOOP_CFG3", 0);
    env.write("LOOP_PULLIN", 0);
  end
  env.write("HANDOFF_LOCK_CFG", (lock_count << env.shift("HANDOFF_LOCK_CFG_LOCK_COUNT"
            )) | (32'(reacquire) << env.shift("HANDOFF_LOCK_CFG_REACQUIRE")) | (cn0_lock_min << env.shift(
            "HANDOFF_LOCK_CFG_CN0_LOCK_MIN")));
endtask

// Truth of a satellite at a receiver sample plus a fraction of a sample
function automatic kg_truth_t truth_at(int satellite, int antenna, longint n, real fraction);
  real t = env.generator.sample_time(antenna, n + env.antenna_offset[antenna]) + fraction / real'(SAMPLE_RATE_HZ);
  return env.generator.satellites[satellite].truth(t - env.generator.antenna_delay_s[antenna]);
endfunction

// Code phase in quarter chips, 0 up to 40,920, at a receiver sample and fraction
function automatic real quarter_chips_at(int satellite, int antenna, longint n, real fraction);
  kg_truth_t truth = truth_at(satellite, antenna, n, fraction);
  return 4.0 * (real'(truth.chip) + truth.chip_fraction);
endfunction

function automatic real circular_distance(real a, real b, real period);
  real d = a - b;
  while (d > period / 2.0) d -= period;
  while (d < -period / 2.0) d += period;
  return d;
endfunction

// START fields of a handoff from a passing result, from the handoff rules
function automatic handoff_start_t handoff_from_result(search_event_t result);
  handoff_start_t start;
  longint doppler_scale = ((longint'(1) << 48) * 125 + longint'(SAMPLE_RATE_HZ)) / (2 * longint'(SAMPLE_RATE_HZ));
  longint back = (longint'(result.n0_frac) * longint'(CODE_RATE_NOMINAL) + 128) >>> 8;
  longint phase = longint'(result.code_phase[0]) * (longint'(1) << 30) + (longint'(1) << 29) - back;
  longint magnitude = (result.doppler[0] < 0) ? -longint'(result.doppler[0]) : longint'(result.doppler[0]);
  longint rate = (magnitude * doppler_scale + (longint'(1) << 15)) >>> 16;
  if (phase < 0) phase += longint'(PRIMARY_LEN) << 32;
  start.ref_sample = result.n0;
  start.ref_chip   = int'(phase >>> 32);
  start.ref_frac   = int'(phase & 64'hFFFF_FFFF);
  start.carr_rate  = (result.doppler[0] < 0) ? -int'(rate) : int'(rate);
  return start;
endfunction

// Ratio tests recomputed from the reported peaks and noise mean
function automatic bit ratio_pass(search_event_t result, int t1, int t2);
  return result.power[0] * 256 >= longint'(t1) * result.noise_mean && result.power[0] * 256 >= longint'(t2) *
    result.power[1];
endfunction

// Point the channel model at a handoff start, with the start window it must fall in
function automatic void model_handoff(int channel, int satellite, int gen, search_event_t result, longint latest);
  kg_b1c_satellite sv = env.generator.satellites[satellite];
  handoff_start_t  start = handoff_from_result(result);
  env.expected_gen[channel] = gen;
  env.models[channel].start(gen, result.antenna, start.ref_sample, start.ref_chip, start.ref_frac, 0, start.carr_rate,
                            sv.data_w, sv.data_p, sv.pilot_w, sv.pilot_p, sv.secondary_w, sv.secondary_p, 32, 32);
  env.start_low[channel] = result.n0;
  env.start_high[channel] = latest;
  env.interval_start[channel] = -1;
  env.locked_once[channel] = 1'b0;
  $display("[%0d] channel %0d handoff model: reference %0d chip %0d frac %h rate %0d", env.cycle, channel,
           start.ref_sample, start.ref_chip, start.ref_frac, start.carr_rate);
endfunction

// Wait until a block-centred phase is due at the snapshot start, so one block holds the truth
task automatic centre_snapshot(int satellite, int antenna, longint latency, output int block);
  longint n;
  real q;
  longint wait_samples;
  env.read_sample(n);
  q = quarter_chips_at(satellite, antenna, n + latency - SNAPSHOT_SAMPLES + DECIMATION - 3 * DECIMATION, 0.5);
  wait_samples = longint
      '((NUM_HYPOTHESES / 2 - (int'($floor(q)) % NUM_HYPOTHESES) + NUM_HYPOTHESES) % NUM_HYPOTHESES) * DECIMATION;
  env.samples(wait_samples);
  env.read_sample(n);
  q = quarter_chips_at(satellite, antenna, n + latency - SNAPSHOT_SAMPLES + DECIMATION - 3 * DECIMATION, 0.5);
  block = int'($floor(q)) / NUM_HYPOTHESES;
  $display("[%0d] predicted code phase %.1f quarter chips at the snapshot start, block %0d", env.cycle, q, block);
endtask

// Check every record that came in before the first one of a generation the testbench has not taken up
function automatic void settle_to_new_generation();
  while (env.track_entries.size() > 0) begin
    automatic track_record_t record = track_record_t'(env.track_entries[0].entry);
    if (record.channel < NUM_CHANNELS && !record.flags[FLAG_DISCARDED] &&
        int'(record.gen) != env.expected_gen[record.channel])
      break;
    env.check_track(env.track_entries.pop_front(), 1'b0);
  end
  while (env.meas_entries.size() > 0) begin
    automatic meas_record_t record = meas_record_t'(env.meas_entries[0].entry);
    if (record.channel < NUM_CHANNELS && int'(record.gen) != env.expected_gen[record.channel]) break;
    env.check_meas(env.meas_entries.pop_front());
  end
endfunction

// Check a handed-off channel's start against the generator at its start sample
function automatic void check_handoff_start(int channel, int satellite, real doppler_bound_hz = 62.5);
  kg_channel_model model = env.models[channel];
  kg_code_state_t code = model.code_state(model.start_sample);
  kg_truth_t truth = truth_at(satellite, model.antenna, model.start_sample, 0.0);
  real model_chips = real'(code.chip) + real'(code.frac) / 4294967296.0;
  real code_error = circular_distance(model_chips, real'(truth.chip) + truth.chip_fraction, real'(PRIMARY_LEN));
  real doppler_error = real'(model.carr_rate0) * real'(SAMPLE_RATE_HZ) / 4294967296.0 - truth.doppler_hz;
  env.check(code_error <= 0.25 && code_error >= -0.25, $sformatf(
            "channel %0d start at sample %0d: code %.4f chip from the generator", channel, model.start_sample,
            code_error));
  env.check(doppler_error <= doppler_bound_hz && doppler_error >= -doppler_bound_hz, $sformatf(
            "channel %0d start Doppler %.1f Hz from the generator, bound %.1f Hz", channel, doppler_error,
            doppler_bound_hz));
endfunction
