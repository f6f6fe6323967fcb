// Front end test environment, included in every test top

// Each test uses part of this environment, and its bookkeeping mixes int, longint and queue sizes
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
// Monitors update their records in order within one clock edge
/* verilator lint_off BLKSEQ */
// Sample clock edges come from real-valued delays with jitter
/* verilator lint_off ZERODLY */
// One source process per antenna drives its own element of the sample vector
/* verilator lint_off MULTIDRIVEN */

import kg_pkg::*;
import kg_csr_pkg::*;
import kg_build_pkg::*;
import tb_fe_notch_pkg::*;
import tb_fe_pkg::*;

localparam int NA = NUM_ANTENNAS;
localparam real CORE_PERIOD = 3056.0;
localparam real SAMPLE_PERIOD = CORE_PERIOD * CYCLES_PER_SAMPLE;
localparam int MODE_TAG = 0;
localparam int MODE_ANALOG = 1;
localparam int ALIGN_LEN = REAL_IF_INPUT ? 48 : 2;
localparam int HANDSHAKE_BOUND = 10;
localparam int NOTCH_DELAY = REAL_IF_INPUT ? 6 : 4;
localparam int HISTORY_LEN = 64;

// DUT and its buses
logic                              clk;
logic                              rst_n;
logic          [NA-1:0]            ant_clk;
logic          [NA-1:0]            ant_rst_n;
raw_sample_t   [NA-1:0]            ant_sample;
logic          [NA-1:0][GAIN_W-1:0] ant_gain;
fe_cfg_t       [NA-1:0]            fe_cfg;
fe_status_t    [NA-1:0]            fe_status;
time_status_t                      time_status;
logic                              sample_error_event;
logic                              realign_event;
notch_cfg_t    [NA-1:0]            notch_cfg;
notch_status_t [NA-1:0]            notch_status;
logic                              notch_ready;

kg_slot_if slot ();
kg_raw_if raw ();
kg_decim_if decim ();
kg_notch_if notch_bus ();

assign notch_bus.ready = notch_ready;

kg_sample_front dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .ant_clk           (ant_clk),
    .ant_rst_n         (ant_rst_n),
    .ant_sample        (ant_sample),
    .ant_gain          (ant_gain),
    .slot              (slot.source),
    .raw               (raw.source),
    .decim             (decim.source),
    .fe_cfg            (fe_cfg),
    .fe_status         (fe_status),
    .time_status       (time_status),
    .sample_error_event(sample_error_event),
    .realign_event     (realign_event),
    .notch_cfg         (notch_cfg),
    .notch_status      (notch_status),
    .notch             (notch_bus.source)
);

// Bookkeeping
rng_t    rng;
int      passed;
int      failed;
longint  cycle_count;
longint  watchdog_limit = 2_000_000;
bit      clocks_started;

function automatic void check(input bit ok, input string what);
  if (ok) passed++;
  else begin
    failed++;
    $error("%s", what);
  end
endfunction

task automatic finish(input string name);
  if (model_enable) begin
    check_events_drained();
    $display("%s: %0d notch events in order, %0d dropped", name, events_matched, drops_seen);
  end
  $display("%s: %0d passed, %0d failed", name, passed, failed);
  $finish;
endtask

initial begin
  string seed_name;
  if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
  rng = new(seed_of(seed_name));
  $display("seed %s, build %s", seed_name, BUILD_NAME);
end

// Core clock and watchdog
initial begin
  clk = 1'b0;
  forever #(CORE_PERIOD / 2) clk = ~clk;
end

always @(posedge clk) begin
  cycle_count++;
  if (cycle_count > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle_count);
end

// Sample sources
real         ant_ppm     [NA];
real         ant_offset  [NA];
real         ant_jitter  [NA];
bit          ant_run     [NA];
int          ant_mode    [NA];
int          tag_counter [NA];
raw_sample_t log_code    [NA][$];
real         log_time    [NA][$];
real         log_phase_t [NA][$];
real         driven_t    [NA];

// Front-end model: noise, tone and pulses through the gain, then quantized
real         sigma       [NA];
real         amplitude   [NA];
real         offset_i    [NA];
real         offset_q    [NA];
real         tone_amp    [NA];
real         tone_hz     [NA];
real         pulse_rate  [NA];
real         pulse_amp   [NA];
real         db_per_step = 0.75;
longint      edge_count  [NA];

function automatic int quantize_input(input real value);
  int level;
  if (REAL_IF_INPUT) return 0;
  level = $rtoi($floor(value / 2.0));
  if (level > 7) level = 7;
  if (level < -8) level = -8;
  return level;
endfunction

function automatic raw_sample_t next_code(input int antenna);
  if (ant_mode[antenna] == MODE_TAG) begin
    if (REAL_IF_INPUT) return raw_sample_t'(rng.below(4));
    tag_counter[antenna] = tag_counter[antenna] % 255 + 1;
    return raw_sample_t'(tag_counter[antenna]);
  end else begin
    real g;
    real t;
    real value_i;
    real value_q;
    g = amplitude[antenna] * $pow(10.0, (real'(ant_gain[antenna]) - 32.0) * db_per_step / 20.0);
    t = real'(edge_count[antenna]) / real'(SAMPLE_RATE_HZ);
    driven_t[antenna] = t;
    value_i = sigma[antenna] * rng.gaussian();
    value_q = sigma[antenna] * rng.gaussian();
    if (REAL_IF_INPUT) begin
      value_i += tone_amp[antenna] * $cos(2.0 * PI * (real'(SAMPLE_RATE_HZ) / 4.0 + tone_hz[antenna]) * t);
    end else begin
      value_i += tone_amp[antenna] * $cos(2.0 * PI * tone_hz[antenna] * t);
      value_q += tone_amp[antenna] * $sin(2.0 * PI * tone_hz[antenna] * t);
    end
    if (rng.uniform() < pulse_rate[antenna]) begin
      value_i += pulse_amp[antenna];
      value_q -= pulse_amp[antenna];
    end
    value_i = value_i * g + offset_i[antenna];
    value_q = value_q * g + offset_q[antenna];
    if (REAL_IF_INPUT) return raw_sample_t'({value_i < 0.0, value_i >= 2.0 || value_i <= -2.0});
    return raw_sample_t'({4'(quantize_input(value_i)), 4'(quantize_input(value_q))});
  end
endfunction

for (genvar a = 0; a < NA; a++) begin : g_source
  initial begin
    real next_edge;
    real period;
    real wobble;
    ant_clk[a] = 1'b0;
    ant_rst_n[a] = 1'b0;
    ant_sample[a] = '0;
    wait (clocks_started);
    next_edge = $realtime + ant_offset[a] * SAMPLE_PERIOD;
    forever begin
      period = SAMPLE_PERIOD / (1.0 + ant_ppm[a] * 1.0e-6);
      wobble = (rng.uniform() - 0.5) * 2.0 * ant_jitter[a] * SAMPLE_PERIOD;
      #(next_edge + wobble - $realtime);
      if (ant_run[a]) ant_clk[a] = 1'b1;
      #(period / 2.0);
      ant_clk[a] = 1'b0;
      next_edge += period;
    end
  end

  always @(posedge ant_clk[a]) begin
    if (ant_rst_n[a]) begin
      log_code[a].push_back(ant_sample[a]);
      log_time[a].push_back($realtime);
      log_phase_t[a].push_back(driven_t[a]);
    end
    edge_count[a]++;
    ant_sample[a] <= next_code(a);
  end
end

// Resets
longint reset_floor [NA];
longint reset_ceiling[NA];
bit     in_core_reset;

task automatic reset_antenna(input int antenna, input int cycles);
  @(posedge ant_clk[antenna]);
  ant_rst_n[antenna] <= 1'b0;
  #1;
  realign_stream(antenna, log_code[antenna].size());
  if (antenna == 0 && NA > 1) realign_stream(NA - 1, log_code[NA-1].size(), cycles + 4 * handshake_bound);
  repeat (cycles) @(posedge ant_clk[antenna]);
  ant_rst_n[antenna] <= 1'b1;
  #1;

  // Antenna 1 must not pair with samples taken while antenna 0 was away
  if (antenna == 0 && NA > 1) reset_floor[NA-1] = log_code[NA-1].size();
endtask

task automatic reset_core(input int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  in_core_reset = 1'b1;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  #1;
  in_core_reset = 1'b0;
  for (int a = 0; a < NA; a++) realign_stream(a, log_code[a].size());
  reset_models();
endtask

// Bring everything up with nominal clocks
task automatic start(input int core_reset_cycles = 20);
  check(NOTCH_LATENCY == NOTCH_DELAY, $sformatf("NOTCH_LATENCY %0d, specified %0d", NOTCH_LATENCY, NOTCH_DELAY));
  for (int a = 0; a < NA; a++) begin
    if (ant_run[a] == 0) ant_run[a] = 1'b1;
  end
  rst_n = 1'b0;
  clocks_started = 1'b1;
  repeat (core_reset_cycles) @(posedge clk);
  for (int a = 0; a < NA; a++) ant_rst_n[a] <= 1'b1;
  rst_n <= 1'b1;
  #1;
  for (int a = 0; a < NA; a++) realign_stream(a, 0);
  reset_models();
endtask

// Change a configuration where the model expects it, a cycle before the slot timer pops the next sample
task automatic set_cfg(input int antenna, input fe_cfg_t cfg);
  @(posedge clk iff int'(slot.cycle) == (2 - NOTCH_DELAY + CYCLES_PER_SAMPLE) % CYCLES_PER_SAMPLE);
  fe_cfg[antenna] = cfg;
endtask

task automatic wait_slots(input int count);
  repeat (count) @(posedge clk iff slot.slot_start);
  #1;
endtask

// Track delivered samples against the source log
bit          track_enable = 1'b1;
bit          allow_drops  [NA];
longint      track_next   [NA];
raw_sample_t pending_codes[NA][$];
longint      delivered    [NA];
longint      skipped      [NA];
longint      last_index   [NA];
longint      first_index  [NA];
longint      first_n      [NA];
longint      current_n;
bit          track_antenna[NA];
longint      old_next     [NA];
longint      continue_until[NA];

int          handshake_bound = HANDSHAKE_BOUND;
longint      slowest_start[NA];

function automatic void realign_stream(input int antenna, input longint floor_index, input int bound = -1);
  if (bound < 0) bound = handshake_bound;
  // A second reset before the stream realigned keeps the samples popped before the first one
  if (track_next[antenna] >= 0 || cycle_count > continue_until[antenna]) old_next[antenna] = track_next[antenna];
  continue_until[antenna] = cycle_count + 16 + NOTCH_DELAY;
  track_next[antenna] = -1;
  pending_codes[antenna] = {};
  reset_floor[antenna] = floor_index;
  reset_ceiling[antenna] = floor_index + bound;
endfunction

function automatic void align(input int antenna);
  longint found_index;
  longint start_index;
  found_index = -1;
  start_index = reset_floor[antenna] > 16 ? reset_floor[antenna] - 16 : 0;
  for (longint s = start_index; s + ALIGN_LEN <= log_code[antenna].size(); s++) begin
    bit match;
    match = 1'b1;
    for (int k = 0; k < ALIGN_LEN; k++) begin
      if (log_code[antenna][s+k] != pending_codes[antenna][k]) match = 1'b0;
    end
    if (match) begin
      found_index = s;
      break;
    end
  end
  check(found_index >= 0, $sformatf("antenna %0d: delivered samples %p found nowhere in the source after index %0d of %0d (next %0d)",
                                    antenna, pending_codes[antenna], reset_floor[antenna], log_code[antenna].size(),
                                    old_next[antenna]));
  if (found_index < 0) return;
  check(found_index >= reset_floor[antenna],
        $sformatf("antenna %0d: stale sample %0d delivered, reset ended at %0d", antenna, found_index,
                  reset_floor[antenna]));
  check(allow_drops[antenna] || found_index <= reset_ceiling[antenna],
        $sformatf("antenna %0d: first sample %0d after reset ended at %0d, over the bound", antenna, found_index,
                  reset_floor[antenna]));
  if (found_index - reset_floor[antenna] > slowest_start[antenna]) begin
    slowest_start[antenna] = found_index - reset_floor[antenna];
  end
  first_index[antenna] = found_index;
  first_n[antenna] = current_n - ALIGN_LEN + 1;
  last_index[antenna] = found_index + ALIGN_LEN - 1;
  track_next[antenna] = found_index + ALIGN_LEN;
  delivered[antenna] += ALIGN_LEN;
  pending_codes[antenna] = {};
endfunction

function automatic void track(input int antenna, input raw_sample_t code);
  if (track_next[antenna] < 0) begin
    // Samples popped just before a reset still come out
    if (pending_codes[antenna].size() == 0 && old_next[antenna] >= 0 && cycle_count <= continue_until[antenna] &&
        old_next[antenna] < log_code[antenna].size() && log_code[antenna][old_next[antenna]] == code) begin
      passed++;
      last_index[antenna] = old_next[antenna];
      old_next[antenna]++;
      delivered[antenna]++;
      return;
    end
    old_next[antenna] = -1;
    pending_codes[antenna].push_back(code);
    if (pending_codes[antenna].size() == ALIGN_LEN) align(antenna);
    return;
  end
  if (track_next[antenna] < log_code[antenna].size() && log_code[antenna][track_next[antenna]] == code) begin
    passed++;
    last_index[antenna] = track_next[antenna];
    track_next[antenna]++;
    delivered[antenna]++;
    return;
  end
  if (allow_drops[antenna] && !REAL_IF_INPUT) begin
    for (longint s = track_next[antenna] + 1; s < log_code[antenna].size() && s < track_next[antenna] + 250; s++) begin
      if (log_code[antenna][s] == code) begin
        skipped[antenna] += s - track_next[antenna];
        last_index[antenna] = s;
        track_next[antenna] = s + 1;
        delivered[antenna]++;
        return;
      end
    end
  end
  if (allow_drops[antenna] && REAL_IF_INPUT) begin
    delivered[antenna]++;
    return;
  end
  check(1'b0, $sformatf("antenna %0d: sample out of order at source index %0d (got %h, expected %h)", antenna,
                        track_next[antenna], code, log_code[antenna][track_next[antenna]]));
  track_next[antenna]++;
endfunction

// Slot bus protocol and records
typedef struct {
  longint      n;
  raw_sample_t raw_code[NA];
  int          sample_i[NA];
  int          sample_q[NA];
  bit          present [NA];
  bit          notch_flag[NA];
  notch_status_t notch_status[NA];
  real         when;
} slot_record_t;

slot_record_t slots[$];
longint       expect_n;
longint       last_start_cycle;
longint       realign_pulses;
longint       error_pulses;
sample_n_t    held_n;
cplx_sample_t [NA-1:0] held_sample;
int           underruns_seen;
bit           pairing_check = 1'b1;

// Settings and status of the last cycles, because the notch delays the slot bus behind the earlier stages
typedef fe_cfg_t [NA-1:0] cfg_set_t;
typedef fe_status_t [NA-1:0] status_set_t;
typedef logic [NA-1:0][GAIN_W-1:0] gain_set_t;
cfg_set_t    cfg_history   [$];
status_set_t status_history[$];
gain_set_t   gain_history  [$];

function automatic void record_history();
  cfg_history.push_back(fe_cfg);
  status_history.push_back(fe_status);
  gain_history.push_back(ant_gain);
  if (cfg_history.size() > HISTORY_LEN) begin
    void'(cfg_history.pop_front());
    void'(status_history.pop_front());
    void'(gain_history.pop_front());
  end
endfunction

function automatic int history_index(input int cycles_ago);
  int index;
  index = cfg_history.size() - 1 - cycles_ago;
  return index < 0 ? 0 : index;
endfunction

always @(posedge clk) begin
  record_history();
  if (!rst_n) begin
    expect_n = 0;
    last_start_cycle = -1000;
    underruns_seen = 0;
    held_n = '0;
    held_sample = '0;
  end else begin
    check(raw.valid == slot.slot_start, "raw.valid differs from slot_start");
    if (realign_event) begin
      realign_pulses++;
      check(slot.slot_start, "realign_event outside a slot_start cycle");
    end
    if (sample_error_event) error_pulses++;
    if (slot.slot_start) begin
      slot_record_t record;
      check(cycle_count - last_start_cycle >= CYCLES_PER_SAMPLE,
            $sformatf("slot_start only %0d cycles after the previous one", cycle_count - last_start_cycle));
      check(slot.sample_n == sample_n_t'(expect_n),
            $sformatf("slot n %0d, expected %0d", slot.sample_n, expect_n));
      check(slot.cycle == '0, "slot.cycle is not 0 at slot_start");
      check(raw.sample_n == slot.sample_n, "raw.sample_n differs from slot.sample_n");
      check(time_status.sample_n == slot.sample_n, "time_status.sample_n differs from slot.sample_n");
      last_start_cycle = cycle_count;
      expect_n = slot.sample_n + 1;
      held_n = slot.sample_n;
      held_sample = slot.sample;
      record.n = slot.sample_n;
      record.when = $realtime;
      for (int a = 0; a < NA; a++) begin
        record.raw_code[a] = raw.sample[a];
        record.sample_i[a] = slot.sample[a].i;
        record.sample_q[a] = slot.sample[a].q;
        record.present[a] = 1'b1;
        record.notch_flag[a] = slot.notch_flag[a];
        record.notch_status[a] = notch_status[a];
      end
      if (NA > 1) begin
        // Survey tags are never zero; other inputs need the pairing status
        if (ant_mode[NA-1] == MODE_TAG) record.present[NA-1] = raw.sample[NA-1] != '0;
        begin
          fe_status_t status_then;
          status_then = status_history[history_index(NOTCH_DELAY)][NA-1];
          if (ant_mode[NA-1] != MODE_TAG) begin
            record.present[NA-1] = status_then.paired && int'(status_then.underrun_count) == underruns_seen;
          end
          underruns_seen = int'(status_then.underrun_count);
        end
      end
      // A survey tag is never zero, so a zero code is a missing sample
      for (int a = 0; a < NA; a++) begin
        current_n = record.n;
        if (track_enable && track_antenna[a] && (a == 0 || record.raw_code[a] != '0)) track(a, record.raw_code[a]);
      end
      if (pairing_check && NA > 1 && track_enable && record.raw_code[NA-1] != '0 &&
          track_next[0] > 0 && track_next[NA-1] > 0) begin
        real skew;
        skew = log_time[0][last_index[0]] - log_time[NA-1][last_index[NA-1]];
        if (skew < 0) skew = -skew;
        check(skew < 4.0 * SAMPLE_PERIOD, $sformatf("antennas paired %0.1f sample periods apart", skew / SAMPLE_PERIOD));
      end
      slots.push_back(record);
      model_slot(record);
    end else begin
      check(slot.sample_n == held_n && slot.sample == held_sample, "slot bus changed inside a slot");
    end
    check(!decim.valid || slot.cycle == 5'd2, "decim.valid outside cycle 2 of a slot");
    if (decim.valid) check(decim.sample_n == slot.sample_n, "decim.sample_n differs from slot.sample_n");
    model_cycle();
  end
end

// Reference model of each antenna's chain
bit         model_enable;
chain_model models[NA];
fe_cfg_t    blank_applied[NA];
notch_cfg_t notch_applied[NA];
bit         notch_follow;
bit         decim_expected;
int         model_decim_i[NA];
int         model_decim_q[NA];
longint     decim_seen;

// Notch events: expected from the model, seen on the bus
localparam int EVENT_DEPTH = NA * NOTCH_UNITS;
notch_event_model_t events_expected[$];
notch_event_model_t events_seen[$];
longint     events_accepted;
longint     events_popped;
longint     drops_expected;
longint     drops_seen;
longint     events_matched;
longint     last_model_n;
bit         notch_check_z = 1'b1;

function automatic void reset_models();
  for (int a = 0; a < NA; a++) begin
    if (models[a] == null) models[a] = new(a);
    models[a].reset();
    blank_applied[a] = fe_cfg[a];
    notch_applied[a] = notch_cfg[a];
  end
  notch_follow = 1'b1;
  decim_expected = 1'b0;
  events_expected = {};
  events_seen = {};
  events_accepted = 0;
  events_popped = 0;
  drops_expected = 0;
  drops_seen = 0;
  last_model_n = -1;
endfunction

function automatic string event_text(input notch_event_model_t event_record);
  return $sformatf("antenna %0d unit %0d %s at n %0d", event_record.antenna, event_record.unit,
                   event_record.notching ? "on" : "off", event_record.n);
endfunction

function automatic bit same_event(input notch_event_model_t left, input notch_event_model_t right);
  return left.n == right.n && left.antenna == right.antenna && left.unit == right.unit &&
    left.notching == right.notching;
endfunction

// Pair seen events with expected ones, in the model's order of sample, antenna and unit
function automatic void match_events();
  while (events_seen.size() > 0 && events_seen[0].n <= last_model_n) begin
    int found;
    found = -1;
    for (int index = 0; index < events_expected.size(); index++) begin
      if (same_event(events_expected[index], events_seen[0])) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      check(1'b0, $sformatf("notch event %s not in the model (next expected %s)", event_text(events_seen[0]),
                            events_expected.size() > 0 ? event_text(events_expected[0]) : "none"));
    end else begin
      // Report expected events of earlier samples that never came
      while (events_expected[0].n < events_seen[0].n) begin
        check(1'b0, $sformatf("notch event %s missing", event_text(events_expected[0])));
        void'(events_expected.pop_front());
        found--;
      end
      check(found == 0, $sformatf("notch event %s came before %s of the same sample", event_text(events_seen[0]),
                                  event_text(events_expected[0])));
      events_expected.delete(found);
      events_matched++;
      passed++;
    end
    void'(events_seen.pop_front());
  end
endfunction

// Every expected event must have been seen by now
function automatic void check_events_drained();
  match_events();
  check(events_expected.size() == 0,
        $sformatf("%0d notch events of the model never seen, first %s", events_expected.size(),
                  events_expected.size() > 0 ? event_text(events_expected[0]) : ""));
  check(drops_seen == drops_expected, $sformatf("notch drops %0d, model %0d", drops_seen, drops_expected));
  events_expected = {};
endfunction

always @(posedge clk) begin
  if (rst_n && !in_core_reset) begin
    if (notch_bus.valid && notch_ready) begin
      notch_event_model_t event_record;
      event_record.n = longint'(notch_bus.event_data.sample_n);
      event_record.antenna = int'(notch_bus.event_data.antenna);
      event_record.unit = int'(notch_bus.event_data.unit);
      event_record.notching = notch_bus.event_data.notching;
      events_seen.push_back(event_record);
      events_popped++;
    end
    if (notch_bus.drop) drops_seen++;
  end
end

function automatic void check_notch(input slot_record_t record, input int a);
  notch_model model;
  notch_status_t status;
  model = models[a].notch;
  status = record.notch_status[a];
  check(record.notch_flag[a] == model.flag && status.flag == model.flag,
        $sformatf("n %0d antenna %0d: notch flag %0d, status flag %0d, model %0d", record.n, a,
                  record.notch_flag[a], status.flag, model.flag));
  check(int'(status.gain) == model.gain && longint'(status.clip_count) == model.out_clip_count,
        $sformatf("n %0d antenna %0d: gain %0d clip_count %0d, model %0d and %0d", record.n, a, status.gain,
                  status.clip_count, model.gain, model.out_clip_count));
  for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
    longint z_i;
    longint z_q;
    z_i = longint'($signed(status.unit[unit].z.i));
    z_q = longint'($signed(status.unit[unit].z.q));
    check(status.unit[unit].notching == model.notching[unit] && status.unit[unit].xf_limit == model.xf_limit[unit] &&
            longint'(status.unit[unit].engage_count) == model.engage_count[unit] &&
            longint'(status.unit[unit].clip_count) == model.clip_count[unit],
          $sformatf("n %0d antenna %0d unit %0d: notching %0d xf_limit %0d engage_count %0d clip_count %0d, model %0d %0d %0d %0d",
                    record.n, a, unit, status.unit[unit].notching, status.unit[unit].xf_limit,
                    status.unit[unit].engage_count, status.unit[unit].clip_count, model.notching[unit],
                    model.xf_limit[unit], model.engage_count[unit], model.clip_count[unit]));
    if (notch_check_z) begin
      check(z_i == model.used_z_i[unit] && z_q == model.used_z_q[unit],
            $sformatf("n %0d antenna %0d unit %0d: z (%0d, %0d), model (%0d, %0d)", record.n, a, unit, z_i, z_q,
                      model.used_z_i[unit], model.used_z_q[unit]));
    end
    check(z_i * z_i + z_q * z_q <= (longint'(1) << 28) && model.z_magnitude2(unit) <= (longint'(1) << 28),
          $sformatf("n %0d antenna %0d unit %0d: |z|^2 %0d over 2^28", record.n, a, unit, z_i * z_i + z_q * z_q));
  end
endfunction

function automatic void model_slot(input slot_record_t record);
  if (!model_enable) return;
  for (int a = 0; a < NA; a++) begin
    // The gain of windows closed by earlier slots is out by the slot timer's pop
    begin
      fe_cfg_t cfg_then;
      int      gain_then;
      cfg_then = cfg_history[history_index(NOTCH_DELAY)][a];
      gain_then = int'(gain_history[history_index(NOTCH_DELAY)][a]);
      check(gain_then == models[a].gain_out(cfg_then),
            $sformatf("n %0d antenna %0d: gain %0d, model %0d", record.n, a, gain_then, models[a].gain_out(cfg_then)));
    end
    // Blanking and notch settings in force at the previous slot start apply to this sample
    begin
      fe_cfg_t cfg_used;
      cfg_used = cfg_history[history_index(5 + NOTCH_DELAY)][a];
      cfg_used.blank_enable = blank_applied[a].blank_enable;
      cfg_used.blank_threshold = blank_applied[a].blank_threshold;
      models[a].step(record.raw_code[a], record.present[a], record.n, cfg_used, notch_applied[a]);
      blank_applied[a] = fe_cfg[a];
      notch_applied[a] = notch_cfg[a];
    end
    check(record.sample_i[a] == models[a].out_i && record.sample_q[a] == models[a].out_q,
          $sformatf("n %0d antenna %0d: sample (%0d, %0d), model (%0d, %0d) from blanker (%0d, %0d) live %0d, cascade (%0d, %0d), gain %0d",
                    record.n, a, record.sample_i[a], record.sample_q[a], models[a].out_i, models[a].out_q,
                    models[a].blank_i, models[a].blank_q, models[a].live, models[a].notch.cascade_i,
                    models[a].notch.cascade_q, models[a].notch.gain));
    check_notch(record, a);
    model_decim_i[a] = models[a].decim_i;
    model_decim_q[a] = models[a].decim_q;

    // Queue the model's events through a queue of EVENT_DEPTH entries
    while (models[a].notch.events.size() > 0) begin
      notch_event_model_t event_record;
      event_record = models[a].notch.events.pop_front();
      if (events_accepted - events_popped < EVENT_DEPTH) begin
        events_expected.push_back(event_record);
        events_accepted++;
      end else begin
        drops_expected++;
      end
    end
  end
  notch_follow = 1'b0;
  last_model_n = record.n;
  match_events();
  decim_expected = models[0].decim_due;
endfunction

// Read a DC estimate through a plain signed variable
function automatic int dc_of(input int antenna, input int rail);
  logic signed [15:0] value;
  value = rail == 0 ? fe_status[antenna].dc_i : fe_status[antenna].dc_q;
  return int'(value);
endfunction

function automatic void model_cycle();
  if (!model_enable) return;
  if (notch_follow) begin
    for (int a = 0; a < NA; a++) notch_applied[a] = notch_cfg[a];
  end
  if (slot.cycle == 5'd2) begin
    check(decim.valid == decim_expected, $sformatf("n %0d: decim.valid %0d, model %0d", slot.sample_n, decim.valid,
                                                   decim_expected));
    if (decim.valid) begin
      decim_seen++;
      for (int a = 0; a < NA; a++) begin
        check(int'(decim.sample[a].i) == model_decim_i[a] && int'(decim.sample[a].q) == model_decim_q[a],
              $sformatf("n %0d antenna %0d: decimated (%0d, %0d), model (%0d, %0d)", slot.sample_n, a,
                        decim.sample[a].i, decim.sample[a].q, model_decim_i[a], model_decim_q[a]));
      end
    end
  end
  if (slot.cycle == 5'd6) begin
    for (int a = 0; a < NA; a++) begin
      fe_status_t status;
      fe_cfg_t cfg_then;
      status = status_history[history_index(NOTCH_DELAY)][a];
      cfg_then = cfg_history[history_index(NOTCH_DELAY)][a];
      if (!cfg_then.dc_enable) models[a].dc = '{0, 0};
      check(int'($signed(status.dc_i)) == models[a].dc_status(0) && int'($signed(status.dc_q)) == models[a].dc_status(1),
            $sformatf("antenna %0d: dc (%0d, %0d), model (%0d, %0d)", a, $signed(status.dc_i), $signed(status.dc_q),
                      models[a].dc_status(0), models[a].dc_status(1)));
      check(longint'(status.blank_count) == models[a].blank_count,
            $sformatf("antenna %0d: blank_count %0d, model %0d", a, status.blank_count, models[a].blank_count));
      check(longint'(status.agc_high_count) == models[a].high_count,
            $sformatf("antenna %0d: agc_high_count %0d, model %0d", a, status.agc_high_count,
                      models[a].high_count));
    end
  end
endfunction

// Default configuration: every stage passes the sample through
function automatic fe_cfg_t plain_cfg();
  fe_cfg_t cfg;
  cfg = '0;
  cfg.dc_shift = 4'd8;
  cfg.blank_threshold = '1;
  cfg.agc_window_log2 = 5'd10;
  cfg.agc_level = 6'd8;
  cfg.agc_target = 16'd300;
  cfg.gain_value = 6'd32;
  return cfg;
endfunction

initial begin
  rst_n = 1'b0;
  in_core_reset = 1'b0;
  clocks_started = 1'b0;
  notch_ready = 1'b1;
  for (int a = 0; a < NA; a++) begin
    fe_cfg[a] = plain_cfg();
    notch_cfg[a] = notch_default_cfg();
    ant_ppm[a] = 0.0;
    ant_offset[a] = 0.13 + 0.31 * a;
    ant_jitter[a] = 0.0;
    ant_run[a] = 1'b0;
    ant_mode[a] = MODE_TAG;
    tag_counter[a] = 17 * a;
    sigma[a] = 6.0;
    amplitude[a] = 1.0;
    offset_i[a] = 0.0;
    offset_q[a] = 0.0;
    tone_amp[a] = 0.0;
    tone_hz[a] = 0.0;
    pulse_rate[a] = 0.0;
    pulse_amp[a] = 0.0;
    allow_drops[a] = 1'b0;
    track_antenna[a] = 1'b1;
    edge_count[a] = 0;
    driven_t[a] = 0.0;
  end
end

// Notch settings of one unit
function automatic notch_unit_cfg_t notch_unit(input notch_mode_e mode, input int a = 6, input int step_shift = 10,
                                               input int hold = 2048);
  notch_unit_cfg_t cfg;
  cfg = notch_default_cfg().unit[0];
  cfg.mode = mode;
  cfg.a = NOTCH_A_W'(a);
  cfg.step_shift = NOTCH_SHIFT_W'(step_shift);
  cfg.hold = NOTCH_HOLD_W'(hold);
  return cfg;
endfunction

function automatic notch_z_t zero_of(input int z_i, input int z_q);
  notch_z_t z;
  z.i = NOTCH_Z_W'(z_i);
  z.q = NOTCH_Z_W'(z_q);
  return z;
endfunction

// Change an antenna's notch settings on a random cycle of a slot
task automatic change_notch(input int antenna, input notch_cfg_t cfg);
  repeat (rng.below(CYCLES_PER_SAMPLE)) @(posedge clk);
  #1;
  notch_cfg[antenna] = cfg;
endtask

// Put a CW and noise on every antenna through the analog front-end model
task automatic notch_stimulus(input real tone_level, input real noise_level);
  for (int a = 0; a < NA; a++) begin
    ant_mode[a] = MODE_ANALOG;
    ant_offset[a] = rng.uniform();
    sigma[a] = noise_level;
    tone_amp[a] = tone_level;
    tone_hz[a] = (rng.uniform() - 0.5) * 0.8 * real'(SAMPLE_RATE_HZ) / (REAL_IF_INPUT ? 4.0 : 1.0);
  end
endtask

function automatic longint status_z2(input int antenna, input int unit);
  longint z_i;
  longint z_q;
  z_i = longint'($signed(notch_status[antenna].unit[unit].z.i));
  z_q = longint'($signed(notch_status[antenna].unit[unit].z.q));
  return z_i * z_i + z_q * z_q;
endfunction

// Count the model's updates refused by the bound, and those of them that pulled the zero in
function automatic longint notch_refused();
  longint count;
  count = 0;
  for (int a = 0; a < NA; a++) begin
    for (int unit = 0; unit < NOTCH_UNITS; unit++) count += models[a].notch.sections[unit][0].bound_refused;
  end
  return count;
endfunction

function automatic longint notch_pulled_in();
  longint count;
  count = 0;
  for (int a = 0; a < NA; a++) begin
    for (int unit = 0; unit < NOTCH_UNITS; unit++) count += models[a].notch.sections[unit][0].pulled_in;
  end
  return count;
endfunction

function automatic string notch_summary(input int antenna);
  string text;
  text = $sformatf("antenna %0d gain %0d clip %0d flag %0d", antenna, notch_status[antenna].gain,
                   notch_status[antenna].clip_count, notch_status[antenna].flag);
  for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
    longint z_i;
    longint z_q;
    z_i = longint'($signed(notch_status[antenna].unit[unit].z.i));
    z_q = longint'($signed(notch_status[antenna].unit[unit].z.q));
    text = {text, $sformatf(", unit %0d notching %0d z (%0d, %0d) engaged %0d times", unit,
                            notch_status[antenna].unit[unit].notching, z_i, z_q,
                            notch_status[antenna].unit[unit].engage_count)};
  end
  return text;
endfunction
