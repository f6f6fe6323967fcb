// Channel manager harness shared by the manager testbenches

logic clk = 1'b0;
logic rst_n = 1'b0;
int passed = 0;
int failed = 0;
longint cycle_count = 0;

kg_slot_if slot ();
kg_stream_if #(.T(host_cmd_t)) host_cmds ();
kg_update_if #(.T(lane_cmd_t)) lane_cmd ();
kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
kg_stream_if #(.T(loss_event_t)) loss_events ();
mgr_status_t status;
logic cmd_error_event;

kg_chan_mgr dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot           (slot),
    .host_cmds      (host_cmds),
    .lane_cmd       (lane_cmd),
    .loop_cmds      (loop_cmds),
    .loss_events    (loss_events),
    .status         (status),
    .cmd_error_event(cmd_error_event)
);

always #5 clk = ~clk;

// Slot bus
logic time_running = 1'b1;
sample_n_t sample_now = 48'h0000_1234_5000;
int slot_cycle = 0;

assign slot.sample_n = sample_now;
assign slot.cycle = CYCLE_IN_SLOT_W'(slot_cycle);
assign slot.slot_start = (slot_cycle == 0);
assign slot.sample = '0;

always @(posedge clk) begin
  cycle_count <= cycle_count + 1;
  if (time_running) begin
    if (slot_cycle == CYCLES_PER_SAMPLE - 1) begin
      slot_cycle <= 0;
      sample_now <= sample_now + 1'b1;
    end else begin
      slot_cycle <= slot_cycle + 1;
    end
  end
end

// Output backpressure
int lane_ready_pct = 70;
int loop_ready_pct = 70;

always @(posedge clk) begin
  lane_cmd.ready <= ($urandom_range(99) < lane_ready_pct);
  loop_cmds.ready <= ($urandom_range(99) < loop_ready_pct);
end

// Output capture
typedef struct packed {
  lane_t lane;
  slot_t slot;
  gen_t gen;
  sample_n_t apply_sample;
  lane_cmd_t payload;
} lane_seen_t;

lane_seen_t lane_seen[$];
loop_cmd_t loop_seen[$];
int error_events = 0;

always @(posedge clk) begin
  if (rst_n && lane_cmd.valid && lane_cmd.ready) begin
    lane_seen.push_back('{lane_cmd.lane, lane_cmd.slot, lane_cmd.gen, lane_cmd.apply_sample, lane_cmd.payload});
  end
  if (rst_n && loop_cmds.valid && loop_cmds.ready) loop_seen.push_back(loop_cmds.data);
  if (rst_n && cmd_error_event) error_events++;
end

// Command driver
sample_n_t last_accept_sample;

task automatic send_cmd(host_cmd_t cmd, int gap = 0);
  repeat (gap) @(posedge clk);
  @(negedge clk);
  host_cmds.valid = 1'b1;
  host_cmds.data = cmd;
  while (!host_cmds.ready) @(negedge clk);
  last_accept_sample = sample_now;
  @(posedge clk);
  host_cmds.valid <= 1'b0;
endtask

task automatic check(bit condition, string what);
  if (condition) begin
    passed++;
  end else begin
    failed++;
    $error("%s", what);
  end
endtask

task automatic wait_idle(int limit = 5000);
  int waited;
  waited = 0;
  repeat (4) @(posedge clk);
  while ((status.cmd_busy || dut.s0_valid || dut.s1_valid) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  repeat (4) @(posedge clk);
endtask

task automatic do_reset();
  rst_n <= 1'b0;
  host_cmds.valid <= 1'b0;
  loss_events.valid <= 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
endtask

function automatic host_cmd_t blank_cmd(host_cmd_e op, int channel);
  host_cmd_t cmd;
  cmd = '0;
  cmd.op = op;
  cmd.channel = channel_t'(channel);
  return cmd;
endfunction

// Random loop settings and codes
function automatic host_cmd_t random_start(int channel);
  host_cmd_t cmd;
  cmd = blank_cmd(HOST_CMD_START, channel);
  cmd.antenna = ANTENNA_W'($urandom_range(NUM_ANTENNAS - 1));
  cmd.carr_rate = $urandom();
  cmd.ref_chip = CHIP_IDX_W'($urandom_range(PRIMARY_LEN - 1));
  cmd.ref_code_frac = $urandom();
  cmd.ref_sec_idx = SEC_IDX_W'($urandom_range(SECONDARY_LEN - 1));
  cmd.ref_ms_idx = MS_IDX_W'(cmd.ref_chip / CHIPS_PER_MS);
  cmd.data_code = primary_code_t'($urandom());
  cmd.pilot_code = primary_code_t'($urandom());
  cmd.sec_code = secondary_code_t'($urandom());
  cmd.code_spacing = SPACING_W'($urandom());
  cmd.subc_spacing = SPACING_W'($urandom());
  cmd.loop_cfg = loop_cfg_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  cmd.move_sample = SAMPLE_N_W'({$urandom(), $urandom()});
  return cmd;
endfunction

// Reference model of the channel state
gen_t model_gen[NUM_CHANNELS];
bit model_active[NUM_CHANNELS];
bit model_allocated[NUM_CHANNELS];
bit model_antenna[NUM_CHANNELS];
bit model_reacquire[NUM_CHANNELS];
bit model_reacq_pending[NUM_CHANNELS];
lane_seen_t expect_lane[$];
loop_cmd_t expect_loop[$];
int expect_errors = 0;
int real_checks = 0;

task automatic model_reset();
  foreach (model_gen[k]) begin
    model_gen[k] = '0;
    model_active[k] = 0;
    model_allocated[k] = 0;
    model_antenna[k] = 0;
    model_reacquire[k] = 0;
    model_reacq_pending[k] = 0;
  end
  expect_lane.delete();
  expect_loop.delete();
  lane_seen.delete();
  loop_seen.delete();
  expect_errors = 0;
  error_events = 0;
endtask

function automatic longint signed48(sample_n_t value);
  return longint'({{16{value[SAMPLE_N_W-1]}}, value});
endfunction

// Predict the outputs of one command decided at sample n
function automatic bit model_command(host_cmd_t cmd, sample_n_t n);
  int ch;
  bit channel_ok;
  bit accept;
  sample_n_t start;
  longint delta;
  longint ahead;
  lane_seen_t lane_item;
  loop_cmd_t loop_item;
  phase_t phase;
  real expect_real;
  real got_real;
  real diff;
  ch = int'(cmd.channel);
  channel_ok = ch < NUM_CHANNELS;
  start = n + SAMPLE_N_W'(START_MARGIN);
  delta = signed48(start - cmd.ref_sample);
  ahead = signed48(cmd.move_sample - n);
  lane_item = '0;
  loop_item = '0;
  lane_item.lane = lane_t'(ch / 8);
  lane_item.slot = slot_t'(ch % 8);
  loop_item.channel = cmd.channel;
  accept = 0;
  case (cmd.op)
    HOST_CMD_NOP: return 0;
    HOST_CMD_START: begin
      accept = channel_ok && !model_active[ch] && int'(cmd.antenna) < NUM_ANTENNAS &&
          int'(cmd.ref_chip) < PRIMARY_LEN && int'(cmd.ref_sec_idx) < SECONDARY_LEN && delta > -(64'sd1 <<< 24) &&
          delta < (64'sd1 <<< 24);
      if (accept) begin
        model_gen[ch]++;
        model_active[ch] = 1;
        model_allocated[ch] = 1;
        model_antenna[ch] = cmd.antenna;
        model_reacquire[ch] = cmd.loop_cfg.reacquire;
        model_reacq_pending[ch] = 0;
        phase = handoff_model(longint'(cmd.carr_rate), delta, longint'(cmd.ref_chip),
                              longint'(cmd.ref_code_frac), longint'(cmd.ref_sec_idx));
        lane_item.gen = model_gen[ch];
        lane_item.apply_sample = start;
        lane_item.payload.op = CMD_START;
        lane_item.payload.antenna = cmd.antenna;
        lane_item.payload.nco.carr_rate = cmd.carr_rate;
        lane_item.payload.nco.code_frac = CODE_FRAC_W'(phase.frac);
        lane_item.payload.nco.chip_idx = CHIP_IDX_W'(phase.chip);
        lane_item.payload.nco.ms_idx = MS_IDX_W'(phase.ms);
        lane_item.payload.nco.sec_idx = SEC_IDX_W'(phase.sec);
        lane_item.payload.nco.code_rate = CODE_RATE_W'(phase.code_rate);
        lane_item.payload.data_code = cmd.data_code;
        lane_item.payload.pilot_code = cmd.pilot_code;
        lane_item.payload.sec_code = cmd.sec_code;
        lane_item.payload.code_spacing = cmd.code_spacing;
        lane_item.payload.subc_spacing = cmd.subc_spacing;
        lane_item.payload.sub_dump = 1'b1;
        loop_item.kind = LOOP_ITEM_INIT;
        loop_item.gen = model_gen[ch];
        loop_item.start_sample = start;
        loop_item.antenna = cmd.antenna;
        loop_item.carr_rate = cmd.carr_rate;
        loop_item.code_rate = CODE_RATE_W'(phase.code_rate);
        loop_item.cfg = cmd.loop_cfg;
        expect_lane.push_back(lane_item);
        expect_loop.push_back(loop_item);

        // Cross-check against floating point
        expect_real = handoff_real(longint'(cmd.carr_rate), delta, longint'(cmd.ref_chip),
                                   longint'(cmd.ref_code_frac), longint'(cmd.ref_sec_idx));
        got_real = real'(phase.sec) * real'(PRIMARY_LEN) + real'(phase.chip) + real'(phase.frac) / 4294967296.0;
        diff = got_real - expect_real;
        if (diff > 0.5 * PRIMARY_LEN * SECONDARY_LEN) diff = diff - PRIMARY_LEN * SECONDARY_LEN;
        if (diff < -0.5 * PRIMARY_LEN * SECONDARY_LEN) diff = diff + PRIMARY_LEN * SECONDARY_LEN;
        real_checks++;
        if (diff > 0.02 || diff < -0.02) begin
          $error("integer and floating-point models differ by %f chips", diff);
          failed++;
        end
      end
    end
    HOST_CMD_STOP, HOST_CMD_RELEASE: begin
      accept = channel_ok;
      if (accept) begin
        model_gen[ch]++;
        model_active[ch] = 0;
        if (cmd.op == HOST_CMD_RELEASE) model_allocated[ch] = 0;
        model_reacq_pending[ch] = 0;
        lane_item.gen = model_gen[ch];
        lane_item.apply_sample = start;
        lane_item.payload.op = CMD_STOP;
        lane_item.payload.antenna = model_antenna[ch];
        loop_item.kind = LOOP_ITEM_STOP;
        loop_item.gen = model_gen[ch];
        loop_item.start_sample = start;
        loop_item.antenna = model_antenna[ch];
        expect_lane.push_back(lane_item);
        expect_loop.push_back(loop_item);
      end
    end
    HOST_CMD_MOVE: begin
      accept = NUM_ANTENNAS > 1 && channel_ok && model_active[ch] && ahead >= MOVE_MIN_AHEAD &&
          ahead < 256;
      if (accept) begin
        model_antenna[ch] = !model_antenna[ch];
        lane_item.gen = model_gen[ch];
        lane_item.apply_sample = cmd.move_sample;
        lane_item.payload.op = CMD_MOVE;
        lane_item.payload.antenna = model_antenna[ch];
        expect_lane.push_back(lane_item);
      end
    end
    HOST_CMD_LOOP: begin
      accept = channel_ok && model_active[ch];
      if (accept) begin
        model_reacquire[ch] = cmd.loop_cfg.reacquire;
        loop_item.kind = LOOP_ITEM_SETTINGS;
        loop_item.gen = model_gen[ch];
        loop_item.cfg = cmd.loop_cfg;
        expect_loop.push_back(loop_item);
      end
    end
    default: accept = 0;
  endcase
  if (!accept) expect_errors++;
  return !accept;
endfunction

// Send a command and predict its outputs
task automatic issue(host_cmd_t cmd, int gap = 0);
  bit refused;
  send_cmd(cmd, gap);
  refused = model_command(cmd, last_accept_sample);
endtask

// Compare every output with the prediction, in order
task automatic compare_outputs(string phase_name);
  int lane_bad;
  int loop_bad;
  wait_idle();
  lane_bad = 0;
  loop_bad = 0;
  check(lane_seen.size() == expect_lane.size(),
        $sformatf("%s: %0d lane commands, expected %0d", phase_name, lane_seen.size(), expect_lane.size()));
  check(loop_seen.size() == expect_loop.size(),
        $sformatf("%s: %0d loop items, expected %0d", phase_name, loop_seen.size(), expect_loop.size()));
  for (int k = 0; k < lane_seen.size() && k < expect_lane.size(); k++) begin
    if (lane_seen[k] !== expect_lane[k]) begin
      lane_bad++;
      if (lane_bad <= 4) begin
        $display("  lane %0d got    %p", k, lane_seen[k]);
        $display("  lane %0d expect %p", k, expect_lane[k]);
      end
    end
  end
  for (int k = 0; k < loop_seen.size() && k < expect_loop.size(); k++) begin
    if (loop_seen[k] !== expect_loop[k]) begin
      loop_bad++;
      if (loop_bad <= 4) begin
        $display("  loop %0d got    %p", k, loop_seen[k]);
        $display("  loop %0d expect %p", k, expect_loop[k]);
      end
    end
  end
  check(lane_bad == 0, $sformatf("%s: %0d lane commands differ", phase_name, lane_bad));
  check(loop_bad == 0, $sformatf("%s: %0d loop items differ", phase_name, loop_bad));
  check(error_events == expect_errors,
        $sformatf("%s: %0d refusals, expected %0d", phase_name, error_events, expect_errors));
  $display("%s: %0d lane commands, %0d loop items, %0d refusals checked", phase_name, lane_seen.size(),
           loop_seen.size(), error_events);
  lane_seen.delete();
  loop_seen.delete();
  expect_lane.delete();
  expect_loop.delete();
endtask
