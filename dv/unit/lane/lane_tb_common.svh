// Lane array harness and reference model

localparam int CHANNELS = NUM_LANES * CHANNELS_PER_LANE;
localparam int RING = 256;
localparam int TAPS = NUM_TAPS;
localparam int START_LEAD = 1000 / CYCLES_PER_SAMPLE;
localparam int MAX_CODE_RATE = 32'h2000_0000;

typedef enum int {
  SOURCE_RANDOM,
  SOURCE_CLEAN,
  SOURCE_WORST,
  SOURCE_ZERO
} source_e;

typedef struct {
  bit                    active;
  int                    gen;
  int                    antenna;
  bit [31:0]             carr_phase;
  bit [31:0]             carr_cycles;
  int                    carr_rate;
  bit [31:0]             code_frac;
  int                    chip;
  int                    ms;
  int                    sec;
  bit [31:0]             code_rate;
  bit [31:0]             subc_ofs;
  int                    code_spacing;
  int                    subc_spacing;
  bit                    sub_dump;
  chan_status_t          status;
  primary_code_t         data_code;
  primary_code_t         pilot_code;
  secondary_code_t       sec_code;
  longint                acc_i[TAPS];
  longint                acc_q[TAPS];
} model_channel_t;

typedef struct {
  longint      accept;
  longint      apply;
  int          gen;
  lane_cmd_t   cmd;
} model_cmd_t;

typedef struct {
  longint       accept;
  longint       apply;
  int           gen;
  loop_update_t upd;
} model_loop_t;

typedef struct {
  dump_event_t ev;
  longint      tap_i[TAPS];
  longint      tap_q[TAPS];
} model_dump_t;

typedef struct {
  dump_event_t ev;
  dump_taps_t  taps;
} seen_dump_t;

// Clock, reset and watchdog
logic clk = 1'b0;
logic rst_n = 1'b0;
longint cycle_count = 0;
longint watchdog_limit = 2_000_000;
int checks_passed = 0;
int checks_failed = 0;

always #5 clk = ~clk;

always @(posedge clk) begin
  cycle_count <= cycle_count + 1;
  if (cycle_count > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle_count);
end

task automatic check(input bit condition, input string message);
  if (condition) checks_passed++;
  else begin
    checks_failed++;
    $error("%s", message);
  end
endtask

// Interfaces and the unit
kg_slot_if slot ();
kg_code_rd_if #(.NUM_CLIENTS(NUM_LANES)) code_rd ();
kg_update_if #(.T(lane_cmd_t)) cmd_update ();
kg_update_if #(.T(loop_update_t)) loop_update ();
kg_stream_if #(.T(dump_event_t)) dump_events ();
kg_dump_rd_if dump_rd ();
kg_capture_if capture ();
lane_status_t [NUM_LANES-1:0] lane_status;
logic late_update_event;

kg_lane_array dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot             (slot),
    .code_rd          (code_rd),
    .cmd_update       (cmd_update),
    .loop_update      (loop_update),
    .dump_events      (dump_events),
    .dump_rd          (dump_rd),
    .capture          (capture),
    .lane_status      (lane_status),
    .late_update_event(late_update_event)
);

logic codegen_ready;

// Leave the acquisition and synchronizer ports of the code generator idle
kg_code_rd_if #(.NUM_CLIENTS(1)) acq_rd ();
kg_sec_rd_if sec_rd ();

assign acq_rd.req = '0;
assign acq_rd.store = STORE_PRIMARY;
assign acq_rd.addr = '0;
assign sec_rd.en = 1'b0;
assign sec_rd.addr = '0;

kg_codegen #(
    .NUM_CLIENTS(NUM_LANES)
) u_codegen (
    .clk    (clk),
    .rst_n  (rst_n),
    .code_rd(code_rd),
    .acq_rd (acq_rd),
    .sec_rd (sec_rd),
    .ready  (codegen_ready)
);

// Seed from a readable name
function automatic int unsigned seed_from_name(string name);
  int unsigned h = 32'h811c9dc5;
  for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
  return h;
endfunction

task automatic seed_random();
  string name;
  if (!$value$plusargs("seed_name=%s", name)) name = "amber";
  void'($urandom(seed_from_name(name)));
  $display("seed name %s", name);
endtask

// Legendre sequences and Weil chips
bit legendre_1[PRIMARY_N];
bit legendre_2[SECONDARY_N];

function automatic void build_legendre();
  for (int k = 0; k < PRIMARY_N; k++) legendre_1[k] = 0;
  for (int k = 0; k < SECONDARY_N; k++) legendre_2[k] = 0;
  for (int x = 1; x < PRIMARY_N; x++) legendre_1[(x * x) % PRIMARY_N] = 1;
  for (int x = 1; x < SECONDARY_N; x++) legendre_2[(x * x) % SECONDARY_N] = 1;
endfunction

function automatic int weil_chip(primary_code_t code, int n);
  int a = (n + int'(code.p) - 1) % PRIMARY_N;
  int b = (a + int'(code.w)) % PRIMARY_N;
  return (legendre_1[a] ^ legendre_1[b]) ? -1 : 1;
endfunction

function automatic int secondary_bit(secondary_code_t code, int n);
  int a = (n + int'(code.p) - 1) % SECONDARY_N;
  int b = (a + int'(code.w)) % SECONDARY_N;
  return legendre_2[a] ^ legendre_2[b];
endfunction

// Carrier table from its definition
int lut_cos[32];
int lut_sin[32];

function automatic void build_lut();
  for (int k = 0; k < 32; k++) begin
    lut_cos[k] = int'(13.0 * $cos(2.0 * 3.14159265358979 * (k + 0.5) / 32.0));
    lut_sin[k] = int'(13.0 * $sin(2.0 * 3.14159265358979 * (k + 0.5) / 32.0));
  end
endfunction

// Sample ring and slot timing
source_e source_kind[NUM_ANTENNAS];
int      sample_i[RING][NUM_ANTENNAS];
int      sample_q[RING][NUM_ANTENNAS];
longint  slot_cycle[RING];
longint  next_sample = 1000;
longint  current_sample = 0;
bit      slots_running = 0;
int      slot_gap_max = 0;
longint  model_sample = 0;
bit      model_started = 0;

// Clean signal generator, an own NCO with the programmed rates
bit [63:0]        clean_carr;
int               clean_carr_rate;
bit [31:0]        clean_frac;
bit [31:0]        clean_code_rate;
int               clean_chip;
int               clean_sec;
int               clean_symbol;
primary_code_t    clean_data_code;
primary_code_t    clean_pilot_code;
secondary_code_t  clean_sec_code;
longint           clean_start = 64'h7fff_ffff_ffff_ffff;
longint           clean_epochs[$];
int               clean_epoch_sec[$];

// Worst-case source follows one channel with a fixed carrier phase
longint           worst_start = 64'h7fff_ffff_ffff_ffff;
int               worst_carr_index;
bit [31:0]        worst_frac;
bit [31:0]        worst_code_rate;
int               worst_chip;
bit [31:0]        worst_subc_ofs;
primary_code_t    worst_pilot_code;

function automatic int clip(int v);
  if (v > 31) return 31;
  if (v < -31) return -31;
  return v;
endfunction

function automatic int sc11_of(bit [31:0] phase);
  return phase[31] ? -1 : 1;
endfunction

function automatic int sc61_of(bit [31:0] phase);
  longint h = (longint'(phase) * 12) >> 32;
  return (h % 2 == 0) ? 1 : -1;
endfunction

task automatic make_sample(input longint s, input int antenna, output int si, output int sq);
  case (source_kind[antenna])
    SOURCE_RANDOM: begin
      si = $urandom_range(62) - 31;
      sq = $urandom_range(62) - 31;
    end
    SOURCE_CLEAN: if (s < clean_start) begin
      si = $urandom_range(62) - 31;
      sq = $urandom_range(62) - 31;
    end else begin
      real phase;
      real re;
      real im;
      real cd;
      real cp;
      real s11;
      real s61;
      cd = weil_chip(clean_data_code, clean_chip);
      cp = weil_chip(clean_pilot_code, clean_chip) * (secondary_bit(clean_sec_code, clean_sec) ? -1.0 : 1.0);
      s11 = sc11_of(clean_frac);
      s61 = sc61_of(clean_frac);
      re = 0.5 * clean_symbol * cd * s11 + $sqrt(1.0 / 11.0) * cp * s61;
      im = $sqrt(29.0 / 44.0) * cp * s11;
      phase = 2.0 * 3.14159265358979 * real'(clean_carr[31:0]) / 4294967296.0;
      si = clip(int'(22.0 * (re * $cos(phase) - im * $sin(phase))) + $urandom_range(6) - 3);
      sq = clip(int'(22.0 * (re * $sin(phase) + im * $cos(phase))) + $urandom_range(6) - 3);
      // Advance the generator
      clean_carr = clean_carr + 64'(longint'(clean_carr_rate));
      if (33'(clean_frac) + 33'(clean_code_rate) >= 33'h1_0000_0000) begin
        clean_chip = clean_chip + 1;
        if (clean_chip == PRIMARY_LEN) begin
          clean_chip = 0;
          clean_epochs.push_back(s + 1);
          clean_epoch_sec.push_back(clean_sec);
          clean_sec = (clean_sec + 1) % SECONDARY_LEN;
          clean_symbol = ($urandom_range(1) == 1) ? 1 : -1;
        end
      end
      clean_frac = clean_frac + clean_code_rate;
    end
    SOURCE_WORST: if (s < worst_start) begin
      si = 0;
      sq = 0;
    end else begin
      int c;
      int sn;
      int cp;
      int a;
      int b;
      bit [31:0] phase;
      c = lut_cos[worst_carr_index];
      sn = lut_sin[worst_carr_index];
      cp = weil_chip(worst_pilot_code, worst_chip);
      phase = worst_frac + worst_subc_ofs;
      a = sc61_of(phase);
      b = sc11_of(phase);
      if (FULL_QMBOC) begin
        si = (cp * (3 * a * c - 8 * b * sn) >= 0) ? 31 : -31;
        sq = (cp * (3 * a * sn + 8 * b * c) >= 0) ? 31 : -31;
      end else begin
        si = (-cp * b * sn >= 0) ? 31 : -31;
        sq = (cp * b * c >= 0) ? 31 : -31;
      end
      if (antenna == NUM_ANTENNAS - 1) begin
        if (33'(worst_frac) + 33'(worst_code_rate) >= 33'h1_0000_0000) worst_chip = (worst_chip + 1) % PRIMARY_LEN;
        worst_frac = worst_frac + worst_code_rate;
      end
    end
    default: begin
      si = 0;
      sq = 0;
    end
  endcase
endtask

// Drive the sample slots
initial begin
  int countdown;
  slot.slot_start = 1'b0;
  slot.sample_n = '0;
  slot.sample = '0;
  slot.cycle = '0;
  countdown = 0;
  forever begin
    @(negedge clk);
    if (slots_running && countdown == 0) begin
      int si;
      int sq;
      slot.slot_start = 1'b1;
      slot.sample_n = next_sample;
      slot.cycle = '0;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        make_sample(next_sample, a, si, sq);
        sample_i[next_sample%RING][a] = si;
        sample_q[next_sample%RING][a] = sq;
        slot.sample[a].i = SAMPLE_W'(si);
        slot.sample[a].q = SAMPLE_W'(sq);
      end
      current_sample = next_sample;
      next_sample++;
      countdown = CYCLES_PER_SAMPLE - 1 + ((slot_gap_max > 0) ? $urandom_range(slot_gap_max) : 0);
    end else begin
      slot.slot_start = 1'b0;
      slot.cycle = slot.cycle + 1'b1;
      if (countdown > 0) countdown--;
    end
  end
end

// Model state
model_channel_t chan[CHANNELS];
model_cmd_t     cmd_pending[CHANNELS][$];
model_loop_t    loop_pending[CHANNELS][$];
model_dump_t    expected_dumps[$];
seen_dump_t     seen_dumps[$];
seen_dump_t     all_seen[$];
int             model_late[NUM_LANES];
int             model_stale[NUM_LANES];
longint         capture_sample = -1;
capture_t       expected_capture[CHANNELS];
bit             expected_capture_ready = 0;
int             late_pulses = 0;
bit             loose[CHANNELS];
longint         dumps_compared = 0;

always @(posedge clk) if (rst_n && late_update_event) late_pulses++;

// Record slot starts and run the model two slots behind
always @(posedge clk) begin
  if (rst_n && slot.slot_start) begin
    longint s;
    s = longint'(slot.sample_n);
    slot_cycle[s%RING] = cycle_count;
    if (!model_started) begin
      model_started = 1;
      model_sample = s;
    end
    while (model_sample <= s - 2) begin
      model_step(model_sample);
      model_sample++;
    end
  end
end

// Record accepted updates
always @(posedge clk) begin
  if (rst_n && cmd_update.valid && cmd_update.ready && int'(cmd_update.lane) < NUM_LANES) begin
    model_cmd_t c;
    c.accept = cycle_count;
    c.apply = longint'(cmd_update.apply_sample);
    c.gen = int'(cmd_update.gen);
    c.cmd = cmd_update.payload;
    cmd_pending[int'(cmd_update.lane)*8+int'(cmd_update.slot)].push_back(c);
  end
  if (rst_n && loop_update.valid && loop_update.ready && int'(loop_update.lane) < NUM_LANES) begin
    model_loop_t u;
    u.accept = cycle_count;
    u.apply = longint'(loop_update.apply_sample);
    u.gen = int'(loop_update.gen);
    u.upd = loop_update.payload;
    loop_pending[int'(loop_update.lane)*8+int'(loop_update.slot)].push_back(u);
  end
end

// Move the code phase by whole chips, with the index carries
function automatic void move_chips(int ch, longint chips);
  int in_ms = chan[ch].chip - 1023 * chan[ch].ms;
  longint moved = chan[ch].chip + chips;
  longint ms_moved = in_ms + chips;
  if (moved < 0) begin
    moved += PRIMARY_LEN;
    chan[ch].sec = (chan[ch].sec + SECONDARY_LEN - 1) % SECONDARY_LEN;
  end else if (moved >= PRIMARY_LEN) begin
    moved -= PRIMARY_LEN;
    chan[ch].sec = (chan[ch].sec + 1) % SECONDARY_LEN;
  end
  if (ms_moved < 0) chan[ch].ms = (chan[ch].ms + 9) % 10;
  else if (ms_moved >= 1023) chan[ch].ms = (chan[ch].ms + 1) % 10;
  chan[ch].chip = int'(moved);
endfunction

function automatic void correct_phase(int ch, longint carr, longint code);
  longint carr_total;
  longint code_total;
  carr_total = longint'({chan[ch].carr_cycles, chan[ch].carr_phase}) + carr;
  chan[ch].carr_cycles = carr_total[63:32];
  chan[ch].carr_phase = carr_total[31:0];
  code_total = longint'(chan[ch].code_frac) + code;
  chan[ch].code_frac = code_total[31:0];
  move_chips(ch, code_total >>> 32);
endfunction

function automatic void clear_acc(int ch);
  for (int t = 0; t < TAPS; t++) begin
    chan[ch].acc_i[t] = 0;
    chan[ch].acc_q[t] = 0;
  end
endfunction

// One sample of one channel, as the specification states it
function automatic void model_channel(int ch, longint s);
  int lane = ch / 8;
  int k = ch % 8;
  longint t0 = slot_cycle[s%RING];
  bit starting;

  // Command first
  if (cmd_pending[ch].size() > 0 && cmd_pending[ch][0].accept <= t0 + k && s >= cmd_pending[ch][0].apply) begin
    model_cmd_t c = cmd_pending[ch].pop_front();
    longint lateness = s - c.apply;
    if (lateness > 255) lateness = 255;
    if (s > c.apply) model_late[lane]++;
    chan[ch].gen = c.gen;
    case (c.cmd.op)
      CMD_START: begin
        chan[ch].active = 1;
        chan[ch].antenna = int'(c.cmd.antenna);
        chan[ch].carr_phase = c.cmd.nco.carr_phase;
        chan[ch].carr_cycles = c.cmd.nco.carr_cycles;
        chan[ch].carr_rate = c.cmd.nco.carr_rate;
        chan[ch].code_frac = c.cmd.nco.code_frac;
        chan[ch].chip = int'(c.cmd.nco.chip_idx);
        chan[ch].ms = int'(c.cmd.nco.ms_idx);
        chan[ch].sec = int'(c.cmd.nco.sec_idx);
        chan[ch].code_rate = c.cmd.nco.code_rate;
        chan[ch].subc_ofs = c.cmd.nco.subc_ofs;
        chan[ch].code_spacing = int'(c.cmd.code_spacing);
        chan[ch].subc_spacing = int'(c.cmd.subc_spacing);
        chan[ch].sub_dump = c.cmd.sub_dump;
        chan[ch].status = '0;
        chan[ch].data_code = c.cmd.data_code;
        chan[ch].pilot_code = c.cmd.pilot_code;
        chan[ch].sec_code = c.cmd.sec_code;
        clear_acc(ch);
        if (lateness > 0)
          correct_phase(ch, longint'(chan[ch].carr_rate) * lateness, longint'(chan[ch].code_rate) * lateness);
      end
      CMD_STOP: chan[ch].active = 0;
      CMD_MOVE: chan[ch].antenna = int'(c.cmd.antenna);
      default: ;
    endcase
  end

  // Then the loop update
  if (loop_pending[ch].size() > 0 && loop_pending[ch][0].accept <= t0 + k && s >= loop_pending[ch][0].apply) begin
    model_loop_t u = loop_pending[ch].pop_front();
    longint lateness = s - u.apply;
    if (lateness > 255) lateness = 255;
    if (u.gen != chan[ch].gen) model_stale[lane]++;
    else begin
      longint carr_delta = longint'(u.upd.carr_rate) - longint'(chan[ch].carr_rate);
      longint code_delta = longint'(u.upd.code_rate) - longint'(chan[ch].code_rate);
      if (s > u.apply) model_late[lane]++;
      chan[ch].carr_rate = u.upd.carr_rate;
      chan[ch].code_rate = u.upd.code_rate;
      chan[ch].subc_ofs = u.upd.subc_ofs;
      chan[ch].sub_dump = u.upd.sub_dump;
      chan[ch].status = u.upd.status;
      chan[ch].sec = (chan[ch].sec + int'(u.upd.sec_adjust)) % SECONDARY_LEN;
      if (lateness > 0) correct_phase(ch, carr_delta * lateness, code_delta * lateness);
    end
  end

  // A START accepted by cycle k + 5 holds the channel off the code
  starting = 0;
  foreach (cmd_pending[ch][i]) begin
    if (cmd_pending[ch][i].cmd.op == CMD_START && cmd_pending[ch][i].accept <= t0 + k + 5) starting = 1;
  end

  // Capture before the advance
  if (s == capture_sample) begin
    expected_capture[ch].active = chan[ch].active;
    expected_capture[ch].gen = gen_t'(chan[ch].gen);
    expected_capture[ch].antenna = ANTENNA_W'(chan[ch].antenna);
    expected_capture[ch].nco.carr_phase = chan[ch].carr_phase;
    expected_capture[ch].nco.carr_cycles = chan[ch].carr_cycles;
    expected_capture[ch].nco.carr_rate = chan[ch].carr_rate;
    expected_capture[ch].nco.code_frac = chan[ch].code_frac;
    expected_capture[ch].nco.chip_idx = CHIP_IDX_W'(chan[ch].chip);
    expected_capture[ch].nco.ms_idx = MS_IDX_W'(chan[ch].ms);
    expected_capture[ch].nco.sec_idx = SEC_IDX_W'(chan[ch].sec);
    expected_capture[ch].nco.code_rate = chan[ch].code_rate;
    expected_capture[ch].nco.subc_ofs = chan[ch].subc_ofs;
    expected_capture[ch].status = chan[ch].status;
  end

  if (!chan[ch].active) return;

  // Correlate
  if (!starting) begin
    int xi = sample_i[s%RING][chan[ch].antenna];
    int xq = sample_q[s%RING][chan[ch].antenna];
    int index = chan[ch].carr_phase[31:27];
    int wi = xi * lut_cos[index] + xq * lut_sin[index];
    int wq = xq * lut_cos[index] - xi * lut_sin[index];
    int n = chan[ch].chip;
    int cd = weil_chip(chan[ch].data_code, n);
    int cp = weil_chip(chan[ch].pilot_code, n);
    int cp_next = weil_chip(chan[ch].pilot_code, (n + 1) % PRIMARY_LEN);
    int cp_prev = weil_chip(chan[ch].pilot_code, (n + PRIMARY_LEN - 1) % PRIMARY_LEN);
    bit [31:0] phi = chan[ch].code_frac + chan[ch].subc_ofs;
    bit [31:0] spacing_code = 32'(chan[ch].code_spacing) << 24;
    bit [31:0] spacing_subc = 32'(chan[ch].subc_spacing) << 24;
    int b = sc11_of(phi);
    int a = sc61_of(phi);
    int b_early = sc11_of(phi + spacing_subc);
    int b_late = sc11_of(phi - spacing_subc);
    int c_early = (longint'(chan[ch].code_frac) + longint'(spacing_code) >= 64'h1_0000_0000) ? cp_next : cp;
    int c_late = (chan[ch].code_frac < spacing_code) ? cp_prev : cp;
    int rr[7];
    int ri[7];
    rr[TAP_DATA_P] = cd * b;
    ri[TAP_DATA_P] = 0;
    rr[TAP_PILOT_P] = 0;
    ri[TAP_PILOT_P] = cp * b;
    rr[TAP_PILOT_E] = 0;
    ri[TAP_PILOT_E] = c_early * b;
    rr[TAP_PILOT_L] = 0;
    ri[TAP_PILOT_L] = c_late * b;
    rr[TAP_PILOT_SE] = 0;
    ri[TAP_PILOT_SE] = cp * b_early;
    rr[TAP_PILOT_SL] = 0;
    ri[TAP_PILOT_SL] = cp * b_late;
    rr[6] = cp * QMBOC_WEIGHT_BOC61 * a;
    ri[6] = cp * QMBOC_WEIGHT_BOC11 * b;
    for (int t = 0; t < TAPS; t++) begin
      chan[ch].acc_i[t] += wi * rr[t] + wq * ri[t];
      chan[ch].acc_q[t] += wq * rr[t] - wi * ri[t];
    end
  end

  // Advance, and dump at the end of an interval
  begin
    longint carr_total = longint'({chan[ch].carr_cycles, chan[ch].carr_phase}) + longint'(chan[ch].carr_rate);
    longint code_total = longint'(chan[ch].code_frac) + longint'(chan[ch].code_rate);
    bit carry = code_total[32];
    bit epoch = 0;
    bit boundary = 0;
    int closed_ms = chan[ch].ms;
    int closed_sec = chan[ch].sec;
    chan[ch].carr_cycles = carr_total[63:32];
    chan[ch].carr_phase = carr_total[31:0];
    chan[ch].code_frac = code_total[31:0];
    if (carry) begin
      chan[ch].chip++;
      if (chan[ch].chip == PRIMARY_LEN) begin
        chan[ch].chip = 0;
        chan[ch].ms = 0;
        chan[ch].sec = (chan[ch].sec + 1) % SECONDARY_LEN;
        epoch = 1;
      end else if (chan[ch].chip % 1023 == 0) begin
        chan[ch].ms++;
        boundary = 1;
      end
    end
    if (epoch || (boundary && chan[ch].sub_dump)) begin
      model_dump_t d;
      d.ev.lane = LANE_W'(lane);
      d.ev.slot = SLOT_W'(k);
      d.ev.gen = gen_t'(chan[ch].gen);
      d.ev.sample = SAMPLE_N_W'(s + 1);
      d.ev.epoch = epoch;
      d.ev.ms_idx = MS_IDX_W'(closed_ms);
      d.ev.sec_idx = SEC_IDX_W'(closed_sec);
      d.ev.sec_chip = starting ? 1'b0 : 1'(secondary_bit(chan[ch].sec_code, closed_sec));
      d.ev.antenna = ANTENNA_W'(chan[ch].antenna);
      d.tap_i = chan[ch].acc_i;
      d.tap_q = chan[ch].acc_q;
      expected_dumps.push_back(d);
      clear_acc(ch);
    end
  end
endfunction

function automatic void model_step(longint s);
  for (int ch = 0; ch < CHANNELS; ch++) model_channel(ch, s);
  if (s == capture_sample) expected_capture_ready = 1;
endfunction

// Take dump events with a chosen readiness and read their slots back
int     ready_percent = 100;
bit     ready_hold_low = 0;
seen_dump_t read_queue[$];
longint read_cycles[$];
int     reads_outstanding = 0;

initial begin
  dump_events.ready = 1'b0;
  forever begin
    @(negedge clk);
    dump_events.ready = !ready_hold_low && ($urandom_range(99) < ready_percent);
  end
end

dump_event_t taken_events[$];

dump_event_t last_taken;
bit          have_taken = 0;

// Events leave in sample, lane, slot order
always @(posedge clk) begin
  if (rst_n && dump_events.valid && dump_events.ready) begin
    if (have_taken)
      check({last_taken.sample, last_taken.lane, last_taken.slot} <
                {dump_events.data.sample, dump_events.data.lane, dump_events.data.slot},
            $sformatf("event order: %s after %s", event_text(dump_events.data), event_text(last_taken)));
    last_taken = dump_events.data;
    have_taken = 1;
    taken_events.push_back(dump_events.data);
  end
end

initial begin
  dump_rd.req = 1'b0;
  dump_rd.lane = '0;
  dump_rd.slot = '0;
  forever begin
    @(negedge clk);
    if (taken_events.size() > 0) begin
      seen_dump_t d;
      d.ev = taken_events.pop_front();
      dump_rd.req = 1'b1;
      dump_rd.lane = d.ev.lane;
      dump_rd.slot = d.ev.slot;
      read_queue.push_back(d);
      read_cycles.push_back(cycle_count);
    end else begin
      dump_rd.req = 1'b0;
    end
  end
end

always @(posedge clk) begin
  if (rst_n && dump_rd.rvalid) begin
    seen_dump_t d;
    if (read_queue.size() == 0) check(0, "dump read answered without a request");
    else begin
      d = read_queue.pop_front();
      check(cycle_count - read_cycles.pop_front() == 2, "dump read latency is not 2 cycles");
      d.taps = dump_rd.taps;
      seen_dumps.push_back(d);
      all_seen.push_back(d);
    end
  end
end

// Compare dumps in order as both sides become available
function automatic string event_text(dump_event_t e);
  return $sformatf("lane %0d slot %0d gen %0d sample %0d epoch %0d ms %0d sec %0d chip %0d ant %0d", e.lane, e.slot,
                   e.gen, e.sample, e.epoch, e.ms_idx, e.sec_idx, e.sec_chip, e.antenna);
endfunction

always @(posedge clk) begin
  while (seen_dumps.size() > 0 && expected_dumps.size() > 0) begin
    seen_dump_t got;
    model_dump_t want;
    bit taps_ok;
    got = seen_dumps.pop_front();
    want = expected_dumps.pop_front();
    taps_ok = 1;
    if (loose[int'(want.ev.lane)*8+int'(want.ev.slot)]) begin
      got.ev.sec_chip = want.ev.sec_chip;
      got.taps = '0;
      for (int t = 0; t < TAPS; t++) begin
        want.tap_i[t] = 0;
        want.tap_q[t] = 0;
      end
    end
    check(got.ev == want.ev, $sformatf("dump event: got %s, expected %s", event_text(got.ev), event_text(want.ev)));
    for (int t = 0; t < TAPS; t++) begin
      check(want.tap_i[t] < 64'sd2147483648 && want.tap_i[t] >= -64'sd2147483648 && want.tap_q[t] < 64'sd2147483648 &&
            want.tap_q[t] >= -64'sd2147483648, $sformatf("tap %0d of the model overflows 32 bits", t));
      if (longint'(got.taps[t].i) != want.tap_i[t] || longint'(got.taps[t].q) != want.tap_q[t]) begin
        taps_ok = 0;
        $display("tap %0d: got %0d %0d, expected %0d %0d", t, got.taps[t].i, got.taps[t].q, want.tap_i[t],
                 want.tap_q[t]);
      end
    end
    check(taps_ok, $sformatf("dump taps of %s", event_text(want.ev)));
    dumps_compared++;
  end
end

// Update senders
task automatic send_cmd(input int channel, input int gen, input longint apply, input lane_cmd_t payload);
  @(negedge clk);
  cmd_update.valid = 1'b1;
  cmd_update.lane = LANE_W'(channel / 8);
  cmd_update.slot = SLOT_W'(channel % 8);
  cmd_update.gen = gen_t'(gen);
  cmd_update.apply_sample = SAMPLE_N_W'(apply);
  cmd_update.payload = payload;
  do @(posedge clk); while (!cmd_update.ready);
  @(negedge clk);
  cmd_update.valid = 1'b0;
endtask

task automatic send_loop(input int channel, input int gen, input longint apply, input loop_update_t payload);
  @(negedge clk);
  loop_update.valid = 1'b1;
  loop_update.lane = LANE_W'(channel / 8);
  loop_update.slot = SLOT_W'(channel % 8);
  loop_update.gen = gen_t'(gen);
  loop_update.apply_sample = SAMPLE_N_W'(apply);
  loop_update.payload = payload;
  do @(posedge clk); while (!loop_update.ready);
  @(negedge clk);
  loop_update.valid = 1'b0;
endtask

function automatic lane_cmd_t start_payload(input int chip, input bit [31:0] frac, input int sec, input int carr_rate,
                                            input bit [31:0] code_rate, input int antenna, input bit sub_dump);
  lane_cmd_t c;
  c = '0;
  c.op = CMD_START;
  c.antenna = ANTENNA_W'(antenna);
  c.nco.carr_phase = $urandom();
  c.nco.carr_cycles = $urandom();
  c.nco.carr_rate = carr_rate;
  c.nco.code_frac = frac;
  c.nco.chip_idx = CHIP_IDX_W'(chip);
  c.nco.ms_idx = MS_IDX_W'(chip / 1023);
  c.nco.sec_idx = SEC_IDX_W'(sec);
  c.nco.code_rate = code_rate;
  c.nco.subc_ofs = $urandom();
  c.data_code.w = PRIMARY_W_W'($urandom_range(5121, 1));
  c.data_code.p = PRIMARY_P_W'($urandom_range(10243, 1));
  c.pilot_code.w = PRIMARY_W_W'($urandom_range(5121, 1));
  c.pilot_code.p = PRIMARY_P_W'($urandom_range(10243, 1));
  c.sec_code.w = SECONDARY_W_W'($urandom_range(1803, 1));
  c.sec_code.p = SECONDARY_P_W'($urandom_range(3607, 1));
  c.code_spacing = SPACING_W'($urandom_range(255));
  c.subc_spacing = SPACING_W'($urandom_range(255));
  c.sub_dump = sub_dump;
  return c;
endfunction

function automatic loop_update_t loop_payload(input int carr_rate, input bit [31:0] code_rate, input int sec_adjust,
                                              input bit sub_dump);
  loop_update_t u;
  u = '0;
  u.carr_rate = carr_rate;
  u.code_rate = code_rate;
  u.subc_ofs = $urandom();
  u.sec_adjust = SEC_IDX_W'(sec_adjust);
  u.sub_dump = sub_dump;
  u.status = chan_status_t'($urandom());
  return u;
endfunction

// Wait until the slot of a sample has started
task automatic wait_sample(input longint s);
  while (current_sample < s) @(posedge clk);
endtask

// Capture one sample and compare every channel with the model
capture_t got_capture[CHANNELS];

task automatic capture_at(input longint s);
  check(current_sample <= s - 2, $sformatf("capture of %0d armed too late", s));
  @(negedge clk);
  capture_sample = s;
  expected_capture_ready = 0;
  capture.arm = 1'b1;
  capture.epoch_sample = SAMPLE_N_W'(s);
  do @(posedge clk); while (!capture.done);
  check(cycle_count - slot_cycle[s%RING] == 14,
        $sformatf("capture done %0d cycles after the epoch slot start", cycle_count - slot_cycle[s%RING]));
  @(negedge clk);
  capture.arm = 1'b0;
  for (int ch = 0; ch < CHANNELS + 2; ch++) begin
    if (ch < CHANNELS) begin
      capture.req = 1'b1;
      capture.lane = LANE_W'(ch / 8);
      capture.slot = SLOT_W'(ch % 8);
    end else capture.req = 1'b0;
    @(posedge clk);
    if (ch >= 2) begin
      check(capture.rvalid, "capture read without rvalid two cycles on");
      got_capture[ch-2] = capture.state;
    end
    @(negedge clk);
  end
  capture.req = 1'b0;
  while (!expected_capture_ready) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (expected_capture[ch].active || got_capture[ch].active)
      check(got_capture[ch] == expected_capture[ch],
            $sformatf("capture of channel %0d at %0d: got %p, expected %p", ch, s, got_capture[ch],
                      expected_capture[ch]));
  end
endtask

// Reset and start the slots
task automatic start_harness();
  seed_random();
  build_legendre();
  build_lut();
  for (int a = 0; a < NUM_ANTENNAS; a++) source_kind[a] = SOURCE_RANDOM;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    chan[ch] = '{default: 0};
    loose[ch] = 0;
    clear_acc(ch);
  end
  cmd_update.valid = 1'b0;
  loop_update.valid = 1'b0;
  capture.arm = 1'b0;
  capture.req = 1'b0;
  capture.epoch_sample = '0;
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  slots_running = 1;
  wait_sample(next_sample + 2);
  while (!codegen_ready) @(posedge clk);
  $display("code stores ready at cycle %0d", cycle_count);
  $display("harness: %s build, %0d lanes, %0d taps", BUILD_NAME, NUM_LANES, NUM_TAPS);
endtask

// Reset the unit in mid-traffic and clear the model
task automatic reset_harness();
  @(negedge clk);
  rst_n = 1'b0;
  cmd_update.payload = '0;
  cmd_update.valid = 1'b0;
  loop_update.valid = 1'b0;
  capture.arm = 1'b0;
  @(posedge clk);
  check(!cmd_update.ready && !loop_update.ready, "ready high during reset");
  repeat (3) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    chan[ch] = '{default: 0};
    clear_acc(ch);
    cmd_pending[ch].delete();
    loop_pending[ch].delete();
  end
  for (int l = 0; l < NUM_LANES; l++) begin
    model_late[l] = 0;
    model_stale[l] = 0;
  end
  expected_dumps.delete();
  seen_dumps.delete();
  taken_events.delete();
  read_queue.delete();
  read_cycles.delete();
  have_taken = 0;
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  check(cmd_update.ready && loop_update.ready, "ready low in the first cycle after reset");
  for (int l = 0; l < NUM_LANES; l++)
    check(lane_status[l] == '0, $sformatf("lane %0d status not cleared by reset", l));
endtask

// Drain and report
task automatic finish_harness(input string name);
  longint stop = next_sample + 4;
  wait_sample(stop);
  ready_hold_low = 0;
  ready_percent = 100;
  repeat (400) @(posedge clk);
  check(expected_dumps.size() == 0, $sformatf("%0d expected dumps never seen", expected_dumps.size()));
  check(seen_dumps.size() == 0, $sformatf("%0d dumps not expected", seen_dumps.size()));
  for (int l = 0; l < NUM_LANES; l++) begin
    check(int'(lane_status[l].late_count) == model_late[l],
          $sformatf("lane %0d late_count %0d, expected %0d", l, lane_status[l].late_count, model_late[l]));
    check(int'(lane_status[l].stale_count) == model_stale[l],
          $sformatf("lane %0d stale_count %0d, expected %0d", l, lane_status[l].stale_count, model_stale[l]));
  end
  $display("%s: %0d dumps compared", name, dumps_compared);
  $display("%s: %0d passed, %0d failed", name, checks_passed, checks_failed);
  $finish;
endtask
