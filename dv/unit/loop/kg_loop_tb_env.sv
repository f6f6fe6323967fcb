// Loop engine test environment

/* verilator lint_off UNUSEDSIGNAL */
// Channel indices are int and records are read in part.

module kg_loop_tb_env;

  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_loop_tb_pkg::*;

  localparam int DUMP_RD_LATENCY = 2;
  localparam int WARP_MARGIN = 4;
  localparam int EVENT_TRANSPORT = 2;
  localparam real SAMPLE_NOISE_SIGMA = 4.0;
  localparam real CARRIER_LUT_GAIN = 12.8;

  // Dump from emission to retirement
  typedef struct {
    longint sample;
    gen_t                 gen;
    logic [MS_IDX_W-1:0]  ms_idx;
    logic [SEC_IDX_W-1:0] sec_idx;
    logic                 sec_chip;
    logic                 epoch;
    longint               cycle;
    dump_taps_t           taps;
    real                  code_error;
    real                  carrier_error;
    int                   data_symbol;
    int                   secondary_chip;
    longint               interval;
    bit                   got_update;
    loop_update_t         update;
    longint               update_cycle;
    longint               update_apply;
    bit                   got_record;
    track_record_t        record;
    entry_t               raw_record;
    bit                   live;
    bit                   expect_stale;
  } dump_entry_t;

  // Item in engine acceptance order, per channel
  typedef struct {
    bit             is_command;
    bit             is_sync;
    loop_cmd_t      command;
    sync_result_t   result;
    longint sample;
  } model_op_t;

  // Request held by the behavioural synchronizer
  typedef struct {
    sync_req_t request;
    longint    ready_cycle;
  } sync_job_t;

  // Loop update held by the lane model
  typedef struct {
    bit           valid;
    gen_t         gen;
    longint       apply_sample;
    loop_update_t payload;
  } lane_update_t;

  logic   clk;
  logic   rst_n;
  logic   engine_rst_n;
  logic   engine_reset_seen;
  longint cycle_count;

  kg_slot_if slot ();
  kg_stream_if #(.T(dump_event_t)) dump_events ();
  kg_dump_rd_if dump_rd ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_update_if #(.T(loop_update_t)) loop_update ();
  kg_stream_if #(.T(entry_t)) track_records ();
  kg_stream_if #(.T(loss_event_t)) loss_events ();
  kg_stream_if #(.T(sync_req_t)) sync_reqs ();
  kg_stream_if #(.T(sync_result_t)) sync_results ();
  loop_global_cfg_t cfg;
  kg_csr_pkg::loop_pullin_cfg_t pullin_cfg;
  loop_status_t status;
  logic loss_event_pulse;
  logic sync_event;

  kg_loop_engine dut (
      .clk(clk),
      .rst_n(engine_rst_n),
      .slot(slot),
      .dump_events(dump_events),
      .dump_rd(dump_rd),
      .loop_cmds(loop_cmds),
      .loop_update(loop_update),
      .track_records(track_records),
      .loss_events(loss_events),
      .sync_reqs(sync_reqs),
      .sync_results(sync_results),
      .cfg(cfg),
      .pullin_cfg(pullin_cfg),
      .status(status),
      .loss_event_pulse(loss_event_pulse),
      .sync_event(sync_event)
  );

  // Test bookkeeping
  int trace_file = 0;
  string test_name = "loop";
  int pass_count = 0;
  int fail_count = 0;
  longint watchdog_cycles = 64'd50_000_000;
  kg_loop_rng rng;
  longint unsigned seed;

  // Lane model
  kg_loop_channel channel[NUM_CHANNELS];
  tap_geometry_t geometry[NUM_CHANNELS];
  logic [SPACING_W-1:0] code_spacing[NUM_CHANNELS];
  logic [SPACING_W-1:0] subc_spacing[NUM_CHANNELS];
  dump_taps_t dump_slot[NUM_CHANNELS];
  bit dump_slot_full[NUM_CHANNELS];
  lane_update_t lane_pending[NUM_CHANNELS];
  bit stop_pending[NUM_CHANNELS];
  longint stop_sample[NUM_CHANNELS];
  bit start_pending[NUM_CHANNELS];
  longint start_sample[NUM_CHANNELS];
  longint start_code[NUM_CHANNELS];
  longint start_carr[NUM_CHANNELS];
  int start_carr_rate[NUM_CHANNELS];
  int unsigned start_code_rate[NUM_CHANNELS];
  int start_secondary[NUM_CHANNELS];
  bit start_sub_dump[NUM_CHANNELS];
  gen_t channel_gen[NUM_CHANNELS];
  real tap_amplitude_scale;
  real noise_sigma;

  // Taps that replace the modeled ones, one dump each
  dump_taps_t tap_override[NUM_CHANNELS][$];
  int tap_override_count[NUM_CHANNELS];
  bit open_loop[NUM_CHANNELS];

  // Expectation queues
  dump_entry_t pending[NUM_CHANNELS][$];
  dump_entry_t dump_log[NUM_CHANNELS][$];
  model_op_t model_ops[NUM_CHANNELS][$];
  kg_loop_ref_channel reference[NUM_CHANNELS];
  int log_limit = 20000;
  int expected_losses[NUM_CHANNELS];
  int seen_losses[NUM_CHANNELS];
  loss_event_t loss_log[$];
  longint loss_cycle[$];
  longint last_update_sample[NUM_CHANNELS];
  int cn0_tolerance = 77;
  int cn0_worst = 0;
  int pll_disc_worst = 0;
  int dll_disc_worst = 0;

  // Behavioural synchronizer and its bookkeeping
  sync_job_t sync_jobs[$];
  sync_result_t sync_out[$];
  sync_req_t expected_requests[NUM_CHANNELS][$];
  sync_req_t seen_requests[NUM_CHANNELS][$];
  loss_event_t expected_loss_events[NUM_CHANNELS][$];
  loss_event_t seen_loss_events[NUM_CHANNELS][$];
  sync_result_t sync_log[$];
  int sync_latency = 2000;
  bit sync_hold = 1'b0;
  int sync_ready_percent = 100;
  int sync_requests_total = 0;
  int sync_found_total = 0;
  int sync_failed_total = 0;
  int sync_stale_total = 0;
  int sync_event_count = 0;
  real coherent_i[NUM_CHANNELS];
  real coherent_q[NUM_CHANNELS];
  int coherent_checks = 0;
  int coherent_worst = 0;
  int stream_records = 0;

  // Secondary code parameters named in an INIT, per channel
  function automatic secondary_code_t code_of(int ch);
    secondary_code_t code;
    code.w = SECONDARY_W_W'(ch + 1);
    code.p = SECONDARY_P_W'(3 * ch + 7);
    return code;
  endfunction

  // Agreement of a sign vector with the channel's code at one offset and polarity
  function automatic int agreement(sync_req_t request, int offset, bit invert);
    int ch = int'(request.channel);
    int score = 0;
    for (int i = 0; i < int'(request.count); i++) begin
      automatic int index = (int'(request.start_idx) + i + offset) % SECONDARY_LEN;
      automatic bit positive = !channel[ch].secondary[index];
      if ((request.signs[i] == positive) != invert) score++;
    end
    return score;
  endfunction

  // Best and runner-up over every cyclic offset and both polarities
  function automatic sync_result_t search(sync_req_t request);
    sync_result_t result = '0;
    int best = -1;
    int second = -1;
    int score;
    result.channel = request.channel;
    result.gen = request.gen;
    for (int offset = 0; offset < SECONDARY_LEN; offset++) begin
      for (int invert = 0; invert < 2; invert++) begin
        score = agreement(request, offset, invert[0]);
        if (score > best) begin
          second = best;
          best = score;
          result.offset = SEC_IDX_W'(offset);
          result.polarity = invert[0];
        end else if (score > second) begin
          second = score;
        end
      end
    end
    result.best_score = SYNC_COUNT_W'(best);
    result.second_score = SYNC_COUNT_W'(second);
    result.found = best >= int'(cfg.sync_threshold) && best - second >= int'(cfg.sync_margin);
    return result;
  endfunction

  // Compare what the engine sent with what the reference expects, oldest first
  function automatic void match_requests(int ch);
    while (expected_requests[ch].size() != 0 && seen_requests[ch].size() != 0) begin
      check(seen_requests[ch][0] == expected_requests[ch][0], $sformatf(
            "channel %0d sync request %p, expected %p", ch, seen_requests[ch][0], expected_requests[ch][0]));
      void'(seen_requests[ch].pop_front());
      void'(expected_requests[ch].pop_front());
    end
  endfunction

  function automatic void match_losses(int ch);
    while (expected_loss_events[ch].size() != 0 && seen_loss_events[ch].size() != 0) begin
      check(seen_loss_events[ch][0] == expected_loss_events[ch][0], $sformatf(
            "channel %0d loss event %p, expected %p", ch, seen_loss_events[ch][0], expected_loss_events[ch][0]));
      void'(seen_loss_events[ch].pop_front());
      void'(expected_loss_events[ch].pop_front());
    end
  endfunction

  // Stream queues
  dump_event_t event_queue[$];
  longint event_ready_cycle[$];
  loop_cmd_t command_queue[$];
  int rd_delay[$];
  dump_taps_t rd_data[$];

  // Figures
  longint max_latency_cycles = 0;
  int late_updates = 0;
  int stale_updates = 0;
  int dumps_total = 0;
  int updates_total = 0;
  int records_total = 0;
  int discards_total = 0;
  int pulse_count;
  int accepted_items;

  // Sample timeline
  longint sample_now;
  longint slot_cycle_of_sample;
  int cycle_in_slot;
  bit warp_enable = 1'b1;
  longint warp_limit = 0;
  bit timeline_running = 1'b0;
  bit first_slot;
  bit lanes_frozen = 1'b0;
  int update_ready_percent = 100;
  int record_ready_percent = 100;

  function automatic int lane_of(int ch);
    return ch / CHANNELS_PER_LANE;
  endfunction

  function automatic int slot_of(int ch);
    return ch % CHANNELS_PER_LANE;
  endfunction

  // Checks
  function automatic void check(bit condition, string message);
    if (condition) pass_count++;
    else begin
      fail_count++;
      if (fail_count <= 50) $display("[%0d] %s: ERROR %s", cycle_count, test_name, message);
    end
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s: %s", cycle_count, test_name, message);
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > watchdog_cycles) $fatal(1, "%s: watchdog after %0d cycles", test_name, cycle_count);
  end

  // Seed, scale and channel models
  task automatic setup(string name);
    string seed_name;
    test_name = name;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_from_name(seed_name);
    rng  = new(seed);
    if ($test$plusargs("no_warp")) warp_enable = 1'b0;
    if ($value$plusargs("trace=%s", seed_name)) trace_file = $fopen(seed_name, "w");
    note($sformatf("build %s, seed %s (%016h), %0d channels", BUILD_NAME, seed_name, seed, NUM_CHANNELS));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      channel[ch] = new(ch, seed);
      code_spacing[ch] = 8'd32;
      subc_spacing[ch] = 8'd16;
      geometry[ch].subc_offset = 0.0;
      geometry[ch].qmboc_weight_boc11 = QMBOC_WEIGHT_BOC11;
      geometry[ch].qmboc_weight_boc61 = QMBOC_WEIGHT_BOC61;
      dump_slot_full[ch] = 1'b0;
      lane_pending[ch].valid = 1'b0;
      stop_pending[ch] = 1'b0;
      start_pending[ch] = 1'b0;
      channel_gen[ch] = '0;
      reference[ch] = new();
      expected_losses[ch] = 0;
      seen_losses[ch] = 0;
      last_update_sample[ch] = -1;
      tap_override_count[ch] = 0;
      open_loop[ch] = 1'b0;
    end
    noise_sigma = SAMPLE_NOISE_SIGMA * CARRIER_LUT_GAIN;
    pulse_count = 0;
    accepted_items = 0;
    sample_now = 0;
    slot_cycle_of_sample = 0;
    cycle_in_slot = 0;
    first_slot = 1'b1;
    tap_amplitude_scale = 1.0;
    cfg.apply_delay = 16'(DEFAULT_APPLY_DELAY);
    cfg.sync_enable = 1'b0;
    cfg.sync_signs = 8'd64;
    cfg.sync_threshold = 8'd56;
    cfg.sync_margin = 8'd16;
    pullin_cfg = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      coherent_i[ch] = 0.0;
      coherent_q[ch] = 0.0;
    end
  endtask

  // Reset and timeline start
  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    engine_rst_n = 1'b0;
    timeline_running = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    engine_rst_n <= 1'b1;
    @(posedge clk);
    timeline_running = 1'b1;
  endtask

  // Tap values for one closed interval
  function automatic void make_taps(int ch, longint count, real code_error, cplx_t carrier, int symbol, int chip,
                                    output dump_taps_t taps);
    cplx_t mean[NUM_TAPS];
    cplx_t mean_earlier[NUM_TAPS];
    tap_geometry_t earlier_geometry;
    longint earlier;
    cplx_t cov[NUM_TAPS][NUM_TAPS];
    cplx_t factor[NUM_TAPS][NUM_TAPS];
    cplx_t white[NUM_TAPS];
    cplx_t value;
    real amplitude;
    real noise_scale;
    real cn0;

    // Signal part, split where the subcarrier offset changed
    cn0 = $pow(10.0, channel[ch].cn0_dbhz / 10.0);
    amplitude = channel[ch].present ? noise_sigma * $sqrt(2.0 * cn0 / SAMPLE_RATE) : 0.0;
    geometry[ch].subc_offset = real'(channel[ch].subc_ofs) / TWO_POW_32;
    tap_means(geometry[ch], code_error, symbol, chip, FULL_QMBOC, mean);
    earlier = channel[ch].subc_change - (channel[ch].interval_start - count);
    if (earlier > 0 && earlier < count) begin
      earlier_geometry = geometry[ch];
      earlier_geometry.subc_offset = real'(channel[ch].subc_ofs_before) / TWO_POW_32;
      tap_means(earlier_geometry, code_error, symbol, chip, FULL_QMBOC, mean_earlier);
      for (int i = 0; i < NUM_TAPS; i++)
      mean[i] = cadd(cscale(mean[i], real'(count - earlier) / real'(count)),
                     cscale(mean_earlier[i], real'(earlier) / real'(count)));
    end

    // Correlated noise part
    tap_covariance(geometry[ch], cov);
    cholesky(cov, factor);
    noise_scale = noise_sigma * $sqrt(2.0 * real'(count));
    for (int i = 0; i < NUM_TAPS; i++)
    white[i] = cplx(channel[ch].rng.normal() / $sqrt(2.0), channel[ch].rng.normal() / $sqrt(2.0));
    for (int i = 0; i < NUM_TAPS; i++) begin
      value = cscale(cmul(mean[i], carrier), amplitude * real'(count));
      for (int k = 0; k <= i; k++) value = cadd(value, cscale(cmul(factor[i][k], white[k]), noise_scale));
      value = cscale(value, tap_amplitude_scale);
      taps[i].i = TAP_W'($rtoi(value.re >= 0.0 ? value.re + 0.5 : value.re - 0.5));
      taps[i].q = TAP_W'($rtoi(value.im >= 0.0 ? value.im + 0.5 : value.im - 0.5));
    end
  endfunction

  // Dump whose interval ends earlier sample n
  function automatic void emit_dump(int ch, longint n);
    dump_event_t event_item;
    dump_entry_t entry;
    longint count;
    cplx_t carrier;
    longint mid;

    event_item.lane = lane_t'(lane_of(ch));
    event_item.slot = slot_t'(slot_of(ch));
    event_item.gen = channel[ch].gen;
    event_item.sample = sample_n_t'(n);
    event_item.epoch = (channel[ch].replica_code(n) >>> 32) / PRIMARY_LEN_L !=
        (channel[ch].replica_code(n - 1) >>> 32) / PRIMARY_LEN_L;
    event_item.ms_idx = MS_IDX_W'(channel[ch].replica_ms(n - 1));
    event_item.sec_idx = SEC_IDX_W'(channel[ch].replica_secondary_index(n - 1));
    event_item.sec_chip = channel[ch].secondary[channel[ch].replica_secondary_index(n-1)];
    event_item.antenna = '0;

    // Close the interval and form its taps
    mid = (channel[ch].interval_start + n) / 2;
    entry.data_symbol = channel[ch].true_symbol(mid);
    entry.secondary_chip = channel[ch].true_secondary_chip(mid);
    channel[ch].close_interval(n, count, entry.code_error, carrier);
    entry.carrier_error = $atan2(carrier.im, carrier.re) / (2.0 * PI);
    entry.interval = count;
    make_taps(ch, count, entry.code_error, carrier, entry.data_symbol, entry.secondary_chip, entry.taps);
    if (tap_override_count[ch] != 0) begin
      entry.taps = tap_override[ch].pop_front();
      tap_override_count[ch]--;
    end
    if (dump_slot_full[ch])
      check(1'b0, $sformatf("channel %0d dump slot overwritten earlier read at sample %0d", ch, n));
    dump_slot[ch] = entry.taps;
    dump_slot_full[ch] = 1'b1;

    event_queue.push_back(event_item);
    event_ready_cycle.push_back(cycle_count + longint'(slot_of(ch)) + longint'(EVENT_TRANSPORT));

    entry.sample = n;
    entry.gen = channel[ch].gen;
    entry.ms_idx = event_item.ms_idx;
    entry.sec_idx = event_item.sec_idx;
    entry.sec_chip = event_item.sec_chip;
    entry.epoch = event_item.epoch;
    entry.cycle = cycle_count + 64'd1 + longint'(slot_of(ch));
    entry.got_update = 1'b0;
    entry.got_record = 1'b0;
    entry.live = 1'b0;
    entry.expect_stale = 1'b0;
    pending[ch].push_back(entry);
    dumps_total++;
  endfunction

  // Lane actions at the start of sample n
  function automatic void process_sample(longint n);
    if (lanes_frozen) return;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      // Apply a manager start or stop
      if (start_pending[ch] && start_sample[ch] == n) begin
        start_pending[ch] = 1'b0;
        lane_pending[ch].valid = 1'b0;
        geometry[ch].code_half_spacing = real'(code_spacing[ch]) / 256.0;
        geometry[ch].subc_half_spacing = real'(subc_spacing[ch]) / 256.0;
        channel[ch].start_replica(n, channel_gen[ch], start_code[ch], start_carr[ch], start_carr_rate[ch],
                                  start_code_rate[ch], start_secondary[ch], start_sub_dump[ch]);
      end
      if (stop_pending[ch] && stop_sample[ch] <= n) begin
        stop_pending[ch]   = 1'b0;
        channel[ch].active = 1'b0;
      end
      if (!channel[ch].active) continue;

      // Apply the loop update due now
      if (lane_pending[ch].valid && lane_pending[ch].apply_sample <= n) begin
        apply_update(ch, lane_pending[ch].apply_sample, lane_pending[ch]);
        lane_pending[ch].valid = 1'b0;
      end

      // Dump when this sample closes an interval
      if (channel[ch].next_epoch == n + 1) begin
        emit_dump(ch, n + 1);
        channel[ch].next_epoch = channel[ch].find_next_epoch(n + 1);
      end
    end
  endfunction

  function automatic void apply_update(int ch, longint n, lane_update_t update);
    if (update.gen != channel[ch].gen) begin
      stale_updates++;
      return;
    end
    if (open_loop[ch]) return;
    channel[ch].set_rates(n, update.payload.carr_rate, update.payload.code_rate);
    channel[ch].subc_ofs_before = channel[ch].subc_ofs;
    channel[ch].subc_change = n;
    channel[ch].subc_ofs = update.payload.subc_ofs;
    channel[ch].replica_secondary_start = (channel[ch].replica_secondary_start + int'(update.payload.sec_adjust))
        % SECONDARY_LEN;
    channel[ch].sub_dump = update.payload.sub_dump;
    channel[ch].next_epoch = channel[ch].find_next_epoch(n);
  endfunction

  // Earliest sample the timeline may jump to
  function automatic longint next_event_sample();
    longint target = sample_now + 1;
    longint best = 64'h7FFF_FFFF_FFFF_FFFF;
    if (lanes_frozen) return target;
    if (!warp_enable || event_queue.size() != 0 || command_queue.size() != 0 || rd_delay.size() != 0) return target;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (pending[ch].size() != 0) return target;
      if (lane_pending[ch].valid && lane_pending[ch].apply_sample < best) best = lane_pending[ch].apply_sample;
      if (start_pending[ch] && start_sample[ch] < best) best = start_sample[ch];
      if (stop_pending[ch] && stop_sample[ch] < best) best = stop_sample[ch];
      if (channel[ch].active && channel[ch].next_epoch - 1 < best) best = channel[ch].next_epoch - 1;
    end
    if (warp_limit > target && warp_limit < best) best = warp_limit;

    // Land a few samples early so the engine sees a running slot bus
    if (best - longint'(WARP_MARGIN) > target) target = best - longint'(WARP_MARGIN);
    return target;
  endfunction

  // Record goes to the oldest dump of its channel without one
  function automatic void take_record(entry_t data);
    track_record_t record;
    int ch;
    longint sample;
    record = track_record_t'(data);
    ch = int'(record.channel);
    records_total++;

    // Refuse unknown bits in any field, which only a four-state run can show
    check(!$isunknown(data), $sformatf("record with unknown bits: %h", data));
    check(record.entry_type == ENTRY_TYPE_TRACK || record.entry_type == ENTRY_TYPE_DUMP, $sformatf(
          "record entry type %0h", record.entry_type));
    if (ch >= NUM_CHANNELS) begin
      check(1'b0, $sformatf("record for channel %0d", ch));
      return;
    end
    sample = longint'({record.sample_hi, record.sample_lo});
    foreach (pending[ch][i]) begin
      if (!pending[ch][i].got_record) begin
        check(sample == pending[ch][i].sample && record.gen == pending[ch][i].gen, $sformatf(
              "channel %0d record for sample %0d gen %0d, expected sample %0d gen %0d",
              ch,
              sample,
              record.gen,
              pending[ch][i].sample,
              pending[ch][i].gen
              ));
        pending[ch][i].got_record = 1'b1;
        pending[ch][i].record = record;
        pending[ch][i].raw_record = data;
        if (record.flags[FLAG_DISCARDED]) discards_total++;
        advance_model(ch);
        return;
      end
    end
    check(1'b0, $sformatf("channel %0d record for sample %0d with no dump outstanding", ch, sample));
  endfunction

  // Update goes to the dump it names by apply sample and generation
  function automatic void take_update(longint arrival_cycle);
    automatic int ch = int'(loop_update.lane) * CHANNELS_PER_LANE + int'(loop_update.slot);
    longint apply = longint'(loop_update.apply_sample);
    longint dump_sample = apply - longint'(cfg.apply_delay);
    longint latency;
    longint last_on_time;
    int target;
    updates_total++;
    if (int'(loop_update.slot) >= CHANNELS_PER_LANE || ch >= NUM_CHANNELS) begin
      check(1'b0, $sformatf("update for lane %0d slot %0d", loop_update.lane, loop_update.slot));
      return;
    end
    // Host rates can name a later apply sample, so fall back to the oldest dump of the generation
    target = -1;
    foreach (pending[ch][i]) begin
      if (target < 0 && !pending[ch][i].got_update && pending[ch][i].gen == loop_update.gen &&
          pending[ch][i].sample == dump_sample)
        target = i;
    end
    foreach (pending[ch][i]) begin
      if (target < 0 && !pending[ch][i].got_update && pending[ch][i].gen == loop_update.gen && reference_live_guess(
              ch, i
          ))
        target = i;
    end
    foreach (pending[ch][i]) begin
      if (i == target) begin
        dump_sample = pending[ch][i].sample;
        check(dump_sample > last_update_sample[ch], $sformatf(
              "channel %0d update for sample %0d out of order", ch, dump_sample));
        last_update_sample[ch] = dump_sample;
        latency = arrival_cycle - pending[ch][i].cycle;
        if (latency > max_latency_cycles) max_latency_cycles = latency;
        pending[ch][i].got_update = 1'b1;
        pending[ch][i].update = loop_update.payload;
        pending[ch][i].update_apply = apply;
        pending[ch][i].update_cycle = arrival_cycle;

        // Lane pending register; cycle k of the apply slot is the last on-time cycle
        last_on_time = slot_cycle_of_sample + longint'(slot_of(ch));
        if (apply < sample_now || (apply == sample_now && arrival_cycle > last_on_time)) begin
          late_updates++;
          check(1'b0, $sformatf("channel %0d update for sample %0d arrived late in sample %0d", ch, apply, sample_now));
        end
        if (lane_pending[ch].valid) check(1'b0, $sformatf("channel %0d second update earlier the first applied", ch));
        lane_pending[ch].valid = 1'b1;
        lane_pending[ch].gen = loop_update.gen;
        lane_pending[ch].apply_sample = apply;
        lane_pending[ch].payload = loop_update.payload;
        if (apply <= sample_now) begin
          apply_update(ch, apply, lane_pending[ch]);
          lane_pending[ch].valid = 1'b0;
        end
        advance_model(ch);
        return;
      end
    end
    check(1'b0, $sformatf("channel %0d update gen %0d apply %0d matches no outstanding dump", ch, loop_update.gen, apply
          ));
  endfunction

  // A dump can take an update unless it is already known to be stale
  function automatic bit reference_live_guess(int ch, int index);
    return !(pending[ch][index].got_record && pending[ch][index].record.flags[FLAG_DISCARDED] &&
             pending[ch][index].record.entry_type == ENTRY_TYPE_TRACK);
  endfunction

  // Floating-point discriminators of the taps
  function automatic int float_pll_disc(tap_acc_t prompt);
    real angle = $atan2(real'(prompt.q), real'(prompt.i)) / (2.0 * PI) * 65536.0;
    return fold_angle(int'($floor(angle + 0.5)));
  endfunction

  function automatic real float_dll_ratio(tap_acc_t early, tap_acc_t late);
    real magnitude_early = $sqrt(real'(early.i) * real'(early.i) + real'(early.q) * real'(early.q));
    real magnitude_late = $sqrt(real'(late.i) * real'(late.i) + real'(late.q) * real'(late.q));
    if (magnitude_early + magnitude_late == 0.0) return 0.0;
    return 32768.0 * (magnitude_early - magnitude_late) / (magnitude_early + magnitude_late);
  endfunction

  function automatic longint unsigned model_magnitude(tap_acc_t prompt);
    real magnitude = CORDIC_GAIN * $sqrt(real'(prompt.i) * real'(prompt.i) + real'(prompt.q) * real'(prompt.q));
    return longint'(magnitude);
  endfunction

  // Normalized early-minus-late against floating point
  function automatic void check_ratio(int ch, string name, int value, tap_acc_t early, tap_acc_t late);
    real ratio = float_dll_ratio(early, late);
    real sum = $sqrt(real'(early.i) ** 2 + real'(early.q) ** 2) + $sqrt(real'(late.i) ** 2 + real'(late.q) ** 2);
    real error;
    if (ratio > 32767.0) ratio = 32767.0;
    if (ratio < -32767.0) ratio = -32767.0;
    error = abs_real(real'(value) - ratio);
    if (sum == 0.0) check(value == 0, $sformatf("channel %0d %s %0d with both magnitudes zero", ch, name, value));
    if (sum < 4096.0) return;
    if (int'(error) > dll_disc_worst) dll_disc_worst = int'(error);
    check(error <= 2.0, $sformatf(
          "channel %0d %s %0d, floating point %.1f (early %0d %0d, late %0d %0d)",
          ch,
          name,
          value,
          ratio,
          early.i,
          early.q,
          late.i,
          late.q
          ));
  endfunction

  // Check one dump against the reference, in acceptance order
  function automatic void check_dump(int ch, dump_entry_t entry);
    track_record_t record = entry.record;
    track_record_t expected_record;
    loop_expect_t predicted;
    tap_acc_t prompt = entry.taps[FULL_QMBOC?TAP_QMBOC_P : TAP_PILOT_P];
    int pll_float;
    int pll_error;
    int cn0_model;
    int cn0_error;
    longint sample = entry.sample;

    // Fields common to live and stale records
    expected_record = '0;
    expected_record.entry_type = ENTRY_TYPE_TRACK;
    expected_record.channel = 8'(ch);
    expected_record.gen = entry.gen;
    {expected_record.sample_hi, expected_record.sample_lo} = sample_n_t'(entry.sample);
    expected_record.ms_idx = 4'(entry.ms_idx);
    expected_record.sec_idx = entry.sec_idx;
    expected_record.sec_chip = entry.sec_chip;
    expected_record.antenna = 1'b0;
    expected_record.flags[FLAG_EPOCH] = entry.epoch;
    expected_record.pilot_i = prompt.i;
    expected_record.pilot_q = prompt.q;
    expected_record.data_i = entry.taps[TAP_DATA_P].i;
    expected_record.data_q = entry.taps[TAP_DATA_P].q;

    if (!entry.live) begin
      check(!entry.got_update, $sformatf("channel %0d stale dump at sample %0d got an update", ch, sample));
      expected_record.flags[FLAG_DISCARDED] = 1'b1;
      check(record == expected_record, $sformatf(
            "channel %0d stale record at sample %0d: %h, expected %h", ch, sample, record, expected_record));
      return;
    end

    if (reference[ch].cfg.stream_mode) begin
      check_stream_dump(ch, entry);
      return;
    end

    // Discriminators against floating point
    check(!record.flags[FLAG_DISCARDED], $sformatf("channel %0d live dump at sample %0d marked discarded", ch, sample));
    pll_float = float_pll_disc(prompt);
    pll_error = fold_angle(int'(record.pll_disc) - pll_float);
    if (pll_error < 0) pll_error = -pll_error;
    if ($sqrt(real'(prompt.i) * real'(prompt.i) + real'(prompt.q) * real'(prompt.q)) >= 1024.0) begin
      if (pll_error > pll_disc_worst) pll_disc_worst = pll_error;
      check(pll_error <= 4, $sformatf("channel %0d pll_disc %0d, floating point %0d", ch, record.pll_disc, pll_float));
    end
    check_ratio(ch, "dll_disc", int'(record.dll_disc), entry.taps[TAP_PILOT_E], entry.taps[TAP_PILOT_L]);
    check_ratio(ch, "sll_disc", int'(record.sll_disc), entry.taps[TAP_PILOT_SE], entry.taps[TAP_PILOT_SL]);

    // C/N0 against the model filters
    cn0_model = reference[ch].cn0_step(model_magnitude(prompt));
    cn0_error = int'(record.cn0) - cn0_model;
    if (cn0_error < 0) cn0_error = -cn0_error;
    if (cn0_error > cn0_worst) cn0_worst = cn0_error;
    check(cn0_error <= cn0_tolerance, $sformatf(
          "channel %0d cn0 %0d, model %0d at sample %0d", ch, record.cn0, cn0_model, sample));

    // Coherent pilot sum of the testbench, restarted where the reference starts an interval
    if (reference[ch].sync_state == SYNC_DONE) begin
      automatic real sign = entry.sec_chip ? -1.0 : 1.0;
      if (reference[ch].coherent_count == 0) begin
        coherent_i[ch] = 0.0;
        coherent_q[ch] = 0.0;
      end
      coherent_i[ch] += sign * real'(prompt.i);
      coherent_q[ch] += sign * real'(prompt.q);
    end

    // Everything after the discriminators, bit for bit
    predicted = reference[ch].live_dump(
        int'(record.pll_disc),
        int'(record.dll_disc),
        int'(record.sll_disc),
        int'(record.cn0),
        entry.epoch,
        int'(entry.taps[TAP_DATA_P].i),
        int'(prompt.i),
        entry.sec_chip,
        dump_facts(
            ch, entry, int'(record.coherent_disc))
    );
    expect_side_effects(ch, entry, predicted);
    check_coherent(ch, entry, predicted, int'(record.coherent_disc));
    check(entry.got_update && entry.update == predicted.update, $sformatf(
          "channel %0d update at sample %0d: %p, expected %p", ch, sample, entry.update, predicted.update));
    check(entry.update_apply == predicted.apply_sample, $sformatf(
          "channel %0d update of sample %0d applies at %0d, expected %0d",
          ch,
          sample,
          entry.update_apply,
          predicted.apply_sample
          ));
    expected_record.flags[FLAG_POLARITY] = predicted.update.status.polarity;
    expected_record.flags[FLAG_PLL_LOCK] = predicted.update.status.pll_lock;
    expected_record.flags[FLAG_FLL_LOCK] = predicted.update.status.fll_lock;
    expected_record.flags[FLAG_CODE_LOCK] = predicted.update.status.code_lock;
    expected_record.flags[FLAG_SEC_SYNC] = predicted.update.status.sec_sync;
    expected_record.flags[FLAG_SYMBOL] = predicted.symbol;
    expected_record.coherent_disc = record.coherent_disc;
    expected_record.track_state = 4'(predicted.update.status.state);
    expected_record.soft_symbol = predicted.soft_symbol;
    expected_record.pll_disc = record.pll_disc;
    expected_record.dll_disc = record.dll_disc;
    expected_record.sll_disc = record.sll_disc;
    expected_record.fll_disc = 16'(predicted.fll_disc);
    expected_record.cn0 = record.cn0;
    expected_record.carr_rate = predicted.update.carr_rate;
    expected_record.code_rate = predicted.update.code_rate;
    expected_record.subc_ofs = predicted.update.subc_ofs;
    check(record == expected_record, $sformatf(
          "channel %0d record at sample %0d: %h, expected %h", ch, sample, record, expected_record));
  endfunction

  function automatic loop_dump_facts_t dump_facts(int ch, dump_entry_t entry, int coherent_disc);
    loop_dump_facts_t facts;
    facts.sample = entry.sample;
    facts.sec_idx = int'(entry.sec_idx);
    facts.sec_chip = entry.sec_chip;
    facts.coherent_disc = coherent_disc;
    facts.apply_delay = int'(cfg.apply_delay);
    facts.sync_enable = cfg.sync_enable;
    facts.sync_signs = int'(cfg.sync_signs);
    facts.pullin_dumps = int'(pullin_cfg.dumps);
    facts.pullin_shift = (pullin_cfg.shift > 2'd2) ? 2 : int'(pullin_cfg.shift);
    facts.pullin_dll_shift = int'(pullin_cfg.dll_shift);
    facts.pullin_sll_shift = int'(pullin_cfg.sll_shift);
    facts.channel = ch;
    return facts;
  endfunction

  // Requests and loss events the reference predicts for a dump
  function automatic void expect_side_effects(int ch, dump_entry_t entry, loop_expect_t predicted);
    loss_event_t loss;
    if (predicted.loss) begin
      expected_losses[ch]++;
      loss.channel = channel_t'(ch);
      loss.gen = entry.gen;
      loss.antenna = '0;
      loss.epoch_sample = sample_n_t'(predicted.epoch_sample);
      loss.carr_rate = predicted.update.carr_rate;
      loss.code_rate = predicted.update.code_rate;
      expected_loss_events[ch].push_back(loss);
      match_losses(ch);
    end
    if (predicted.request) begin
      expected_requests[ch].push_back(predicted.sync_request);
      match_requests(ch);
    end
  endfunction

  // Coherent error against the floating-point angle of the testbench's own sum
  function automatic void check_coherent(int ch, dump_entry_t entry, loop_expect_t predicted, int value);
    real angle;
    int  expected;
    int  error;
    if (!predicted.coherent_run) begin
      check(value == 0, $sformatf("channel %0d coherent_disc %0d outside a closed coherent interval", ch, value));
      return;
    end
    angle = $atan2(coherent_q[ch], coherent_i[ch]) / (2.0 * PI) * 65536.0;
    expected = int'($floor(angle + 0.5)) + (predicted.polarity_before ? 32768 : 0);
    error = ((value - expected) % 65536 + 65536 + 32768) % 65536 - 32768;
    if (error < 0) error = -error;
    coherent_checks++;
    if ($sqrt(coherent_i[ch] ** 2 + coherent_q[ch] ** 2) >= 16384.0) begin
      if (error > coherent_worst) coherent_worst = error;
      check(error <= 4, $sformatf(
            "channel %0d coherent_disc %0d, floating point %0d at sample %0d index %0d",
            ch,
            value,
            expected,
            entry.sample,
            entry.sec_idx
            ));
    end
  endfunction

  // Streamed dump: record layout, host rates and apply sample
  function automatic void check_stream_dump(int ch, dump_entry_t entry);
    dump_record_t record = dump_record_t'(entry.raw_record);
    dump_record_t expected = '0;
    loop_expect_t predicted;
    tap_acc_t prompt = entry.taps[FULL_QMBOC?TAP_QMBOC_P : TAP_PILOT_P];
    int shift;
    int dll;
    int sll;
    stream_records++;
    check(entry.got_update, $sformatf("channel %0d streamed dump at sample %0d got no update", ch, entry.sample));

    // Smallest shift that fits all taps into 27 bits
    shift = 0;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      while (!fits_field(longint'(entry.taps[tap].i) >>> shift) ||
             !fits_field(longint'(entry.taps[tap].q) >>> shift)) shift++;
    end
    expected.entry_type = ENTRY_TYPE_DUMP;
    expected.channel = 8'(ch);
    expected.gen = entry.gen;
    {expected.sample_hi, expected.sample_lo} = sample_n_t'(entry.sample);
    expected.ms_idx = 4'(entry.ms_idx);
    expected.sec_chip = entry.sec_chip;
    expected.sec_idx = entry.sec_idx;
    expected.tap_shift = 3'(shift);
    expected.antenna = 1'b0;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      expected.taps[tap].i = DUMP_TAP_W'(longint'(entry.taps[tap].i) >>> shift);
      expected.taps[tap].q = DUMP_TAP_W'(longint'(entry.taps[tap].q) >>> shift);
    end
    expected.flags[FLAG_POLARITY] = entry.update.status.polarity;
    expected.flags[FLAG_PLL_LOCK] = entry.update.status.pll_lock;
    expected.flags[FLAG_FLL_LOCK] = entry.update.status.fll_lock;
    expected.flags[FLAG_CODE_LOCK] = entry.update.status.code_lock;
    expected.flags[FLAG_SEC_SYNC] = entry.update.status.sec_sync;
    expected.flags[FLAG_EPOCH] = entry.epoch;
    check(record === expected, $sformatf(
          "channel %0d streamed record at sample %0d: %h, expected %h", ch, entry.sample, record, expected));

    // The record has no discriminators, so the reference runs on floating-point ones
    dll = int'(float_dll_ratio(entry.taps[TAP_PILOT_E], entry.taps[TAP_PILOT_L]));
    sll = int'(float_dll_ratio(entry.taps[TAP_PILOT_SE], entry.taps[TAP_PILOT_SL]));
    predicted = reference[ch].live_dump(
        float_pll_disc(
            prompt
        ),
        dll,
        sll,
        reference[ch].cn0_step(
            model_magnitude(prompt)
        ),
        entry.epoch,
        int'(entry.taps[TAP_DATA_P].i),
        int'(prompt.i),
        entry.sec_chip,
        dump_facts(
            ch, entry, 0)
    );
    check(entry.update.carr_rate == predicted.update.carr_rate && entry.update.code_rate == predicted.update.code_rate,
          $sformatf(
          "channel %0d streamed dump at sample %0d rates %0d %0d, host rates %0d %0d",
          ch,
          entry.sample,
          entry.update.carr_rate,
          entry.update.code_rate,
          predicted.update.carr_rate,
          predicted.update.code_rate
          ));
    check(entry.update.subc_ofs == predicted.update.subc_ofs && entry.update.sec_adjust == '0, $sformatf(
          "channel %0d streamed dump at sample %0d moved the subcarrier or the secondary index", ch, entry.sample));
    check(entry.update_apply == predicted.apply_sample, $sformatf(
          "channel %0d streamed update of sample %0d applies at %0d, expected %0d",
          ch,
          entry.sample,
          entry.update_apply,
          predicted.apply_sample
          ));
  endfunction

  function automatic bit fits_field(longint value);
    return value >= -(64'sd1 <<< (DUMP_TAP_W - 1)) && value < (64'sd1 <<< (DUMP_TAP_W - 1));
  endfunction

  // One line per checked dump for offline study
  function automatic void trace_dump(int ch, dump_entry_t entry);
    $fdisplay(trace_file, "%0d %0d %0d %0d %.6f %.6f %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", ch, entry.sample,
              entry.interval, entry.epoch, entry.code_error, entry.carrier_error, int'(entry.record.pll_disc),
              int'(entry.record.fll_disc), int'(entry.record.dll_disc), int'(entry.record.cn0),
              int'(entry.record.track_state), int'(entry.record.flags), int'(entry.record.carr_rate),
              int'(entry.record.soft_symbol), int'(entry.record.coherent_disc), int'(entry.record.sll_disc),
              int'(entry.record.subc_ofs));
  endfunction

  // Run the reference over every item of the channel that is complete
  function automatic void advance_model(int ch);
    while (model_ops[ch].size() != 0) begin
      if (model_ops[ch][0].is_command) begin
        reference[ch].command(model_ops[ch][0].command);
        void'(model_ops[ch].pop_front());
        continue;
      end
      if (model_ops[ch][0].is_sync) begin
        case (reference[ch].sync_result(
            model_ops[ch][0].result
        ))
          1: sync_found_total++;
          2: sync_failed_total++;
          default: sync_stale_total++;
        endcase
        coherent_i[ch] = 0.0;
        coherent_q[ch] = 0.0;
        void'(model_ops[ch].pop_front());
        continue;
      end
      if (pending[ch].size() == 0 || pending[ch][0].sample != model_ops[ch][0].sample) begin
        check(1'b0, $sformatf("channel %0d model lost track of dump %0d", ch, model_ops[ch][0].sample));
        void'(model_ops[ch].pop_front());
        continue;
      end
      pending[ch][0].live = reference[ch].is_live(pending[ch][0].gen);
      if (!pending[ch][0].got_record || (pending[ch][0].live && !pending[ch][0].got_update)) break;
      check_dump(ch, pending[ch][0]);
      if (trace_file != 0) trace_dump(ch, pending[ch][0]);
      if (dump_log[ch].size() < log_limit) dump_log[ch].push_back(pending[ch][0]);
      void'(pending[ch].pop_front());
      void'(model_ops[ch].pop_front());
    end
  endfunction

  // One clocked process drives every port so the lane model sees a fixed order
  /* verilator lint_off BLKSEQ */
  // The lane model updates its own state in order within the edge; the ports use nonblocking writes.
  always @(posedge clk) begin
    if (!rst_n) begin
      slot.slot_start <= 1'b0;
      slot.sample_n <= '0;
      slot.cycle <= '0;
      slot.sample <= '0;
      dump_events.valid <= 1'b0;
      loop_cmds.valid <= 1'b0;
      sync_results.valid <= 1'b0;
      sync_reqs.ready <= 1'b0;
      dump_rd.rvalid <= 1'b0;
      loop_update.ready <= 1'b0;
      track_records.ready <= 1'b0;
      loss_events.ready <= 1'b0;
      rd_delay.delete();
      rd_data.delete();
      cycle_in_slot = 0;
    end else begin
      // Handshakes of the cycle that just ended
      if (loop_update.valid && loop_update.ready) take_update(cycle_count);
      if (track_records.valid && track_records.ready) take_record(track_records.data);
      if (loss_events.valid && loss_events.ready) begin
        loss_log.push_back(loss_events.data);
        loss_cycle.push_back(cycle_count);
        if (int'(loss_events.data.channel) < NUM_CHANNELS) begin
          seen_losses[int'(loss_events.data.channel)]++;
          seen_loss_events[int'(loss_events.data.channel)].push_back(loss_events.data);
          match_losses(int'(loss_events.data.channel));
        end else check(1'b0, $sformatf("loss event for channel %0d", loss_events.data.channel));
      end
      if (loss_event_pulse) pulse_count++;
      if (sync_event) sync_event_count++;
      if (sync_reqs.valid && sync_reqs.ready) begin
        automatic sync_job_t job;
        automatic int ch = int'(sync_reqs.data.channel);
        job.request = sync_reqs.data;
        job.ready_cycle = cycle_count + longint'(sync_latency);
        sync_jobs.push_back(job);
        sync_requests_total++;
        if (ch < NUM_CHANNELS) begin
          check(sync_reqs.data.sec_code == code_of(ch), $sformatf(
                "channel %0d sync request names secondary code %h", ch, sync_reqs.data.sec_code));
          seen_requests[ch].push_back(sync_reqs.data);
          match_requests(ch);
        end else check(1'b0, $sformatf("sync request for channel %0d", ch));
        note($sformatf(
             "sync request channel %0d gen %0d, %0d signs from index %0d",
             ch,
             sync_reqs.data.gen,
             sync_reqs.data.count,
             sync_reqs.data.start_idx
             ));
      end
      if (sync_results.valid && sync_results.ready) begin
        automatic model_op_t op;
        op.is_command = 1'b0;
        op.is_sync = 1'b1;
        op.result = sync_results.data;
        accepted_items++;
        sync_log.push_back(sync_results.data);
        note($sformatf(
             "sync result channel %0d gen %0d: found %0b, offset %0d, polarity %0b, scores %0d and %0d",
             sync_results.data.channel,
             sync_results.data.gen,
             sync_results.data.found,
             sync_results.data.offset,
             sync_results.data.polarity,
             sync_results.data.best_score,
             sync_results.data.second_score
             ));
        void'(sync_out.pop_front());
        if (int'(sync_results.data.channel) < NUM_CHANNELS) begin
          model_ops[int'(sync_results.data.channel)].push_back(op);
          advance_model(int'(sync_results.data.channel));
        end else begin
          sync_stale_total++;
        end
      end
      if (dump_events.valid && dump_events.ready) begin
        automatic model_op_t op;
        automatic int ch = int'(dump_events.data.lane) * CHANNELS_PER_LANE + int'(dump_events.data.slot);
        op.is_command = 1'b0;
        op.is_sync = 1'b0;
        op.sample = longint'(dump_events.data.sample);
        accepted_items++;
        model_ops[ch].push_back(op);
        void'(event_queue.pop_front());
        void'(event_ready_cycle.pop_front());
      end
      if (loop_cmds.valid && loop_cmds.ready) begin
        automatic model_op_t op;
        op.is_command = 1'b1;
        op.is_sync = 1'b0;
        op.command = loop_cmds.data;
        accepted_items++;
        model_ops[int'(loop_cmds.data.channel)].push_back(op);
        void'(command_queue.pop_front());
        advance_model(int'(loop_cmds.data.channel));
      end

      // Dump slot reads
      for (int i = 0; i < rd_delay.size(); i++) rd_delay[i]--;
      dump_rd.rvalid <= 1'b0;
      if (rd_delay.size() != 0 && rd_delay[0] == 0) begin
        dump_rd.rvalid <= 1'b1;
        dump_rd.taps   <= rd_data[0];
        void'(rd_delay.pop_front());
        void'(rd_data.pop_front());
      end
      if (dump_rd.req) begin
        automatic int ch = int'(dump_rd.lane) * CHANNELS_PER_LANE + int'(dump_rd.slot);
        if (ch >= NUM_CHANNELS || !dump_slot_full[ch]) begin
          check(1'b0, $sformatf("dump read of empty slot lane %0d slot %0d", dump_rd.lane, dump_rd.slot));
          rd_data.push_back('0);
        end else begin
          rd_data.push_back(dump_slot[ch]);
          dump_slot_full[ch] = 1'b0;
        end
        rd_delay.push_back(DUMP_RD_LATENCY - 1);
      end

      // Slot bus and lane actions
      slot.slot_start <= 1'b0;
      if (timeline_running) begin
        if (cycle_in_slot == CYCLES_PER_SAMPLE - 1 || first_slot) begin
          if (!first_slot) sample_now = next_event_sample();
          first_slot = 1'b0;
          slot_cycle_of_sample = cycle_count + 1;
          cycle_in_slot = 0;
          slot.slot_start <= 1'b1;
          slot.sample_n   <= sample_n_t'(sample_now);
          process_sample(sample_now);
        end else begin
          cycle_in_slot++;
        end
        slot.cycle <= CYCLE_IN_SLOT_W'(cycle_in_slot);
      end

      // Present the next dump event and command
      if (!(dump_events.valid && !dump_events.ready)) begin
        if (event_queue.size() != 0 && event_ready_cycle[0] <= cycle_count) begin
          dump_events.valid <= 1'b1;
          dump_events.data  <= event_queue[0];
        end else dump_events.valid <= 1'b0;
      end
      if (!(loop_cmds.valid && !loop_cmds.ready)) begin
        if (command_queue.size() != 0) begin
          loop_cmds.valid <= 1'b1;
          loop_cmds.data  <= command_queue[0];
        end else loop_cmds.valid <= 1'b0;
      end

      // Search finished requests in order and offer the results
      if (sync_jobs.size() != 0 && sync_jobs[0].ready_cycle <= cycle_count && !sync_hold) begin
        sync_out.push_back(search(sync_jobs[0].request));
        void'(sync_jobs.pop_front());
      end
      if (!(sync_results.valid && !sync_results.ready)) begin
        if (sync_out.size() != 0) begin
          sync_results.valid <= 1'b1;
          sync_results.data  <= sync_out[0];
        end else sync_results.valid <= 1'b0;
      end

      // Sink readiness
      sync_reqs.ready     <= (rng.range(1, 100) <= sync_ready_percent);
      loop_update.ready   <= (rng.range(1, 100) <= update_ready_percent);
      track_records.ready <= (rng.range(1, 100) <= record_ready_percent);
      loss_events.ready   <= 1'b1;
    end
  end

  // Index of the first logged dump of a channel in the given state, or -1
  function automatic int first_in_state(int ch, track_state_e state, int from);
    for (int i = from; i < dump_log[ch].size(); i++) if (dump_log[ch][i].record.track_state == 4'(state)) return i;
    return -1;
  endfunction

  // Wait until every listed channel has locked or the sample limit passes
  task automatic wait_locked(int channels[$], longint sample_limit);
    bit done = 1'b0;
    while (!done && sample_now < sample_limit) begin
      wait_cycles(5_000);
      done = 1'b1;
      foreach (channels[i]) if (first_in_state(channels[i], TRACK_LOCKED, 0) < 0) done = 1'b0;
    end
  endtask

  // Start replicas with the true secondary index, as after a start with a known secondary phase
  bit known_secondary = 1'b1;

  // Subcarrier loop bandwidth and spacing used by every test
  real sll_bandwidth = 2.0;
  int subc_spacing_default = 16;

  // Settings and bounds written by the floating-point models
  real bounds[string];

  function automatic bit read_bounds();
    string path;
    string key;
    real value;
    int file;
    if (!$value$plusargs("loop_bounds=%s", path)) path = $sformatf("build/make/loop/loop_bounds_%s.txt", BUILD_NAME);
    file = $fopen(path, "r");
    if (file == 0) begin
      check(1'b0, $sformatf("cannot open the bounds file %s", path));
      return 1'b0;
    end
    while ($fscanf(file, "%s %f", key, value) == 2) bounds[key] = value;
    $fclose(file);
    note($sformatf("read %0d values from %s", bounds.num(), path));
    return 1'b1;
  endfunction

  // Loop settings command for a running channel
  task automatic send_settings(int ch, loop_cfg_t settings);
    loop_cmd_t command = '0;
    command.kind = LOOP_ITEM_SETTINGS;
    command.channel = channel_t'(ch);
    command.gen = channel_gen[ch];
    command.cfg = settings;
    command_queue.push_back(command);
  endtask

  // Loop settings from bandwidths, with the coefficient mapping of the engine
  function automatic loop_cfg_t make_loop_cfg(real pll_bn, real fll_bn, real dll_bn, real half_spacing, int lock_count,
                                              real cn0_min_dbhz);
    loop_cfg_t settings = '0;
    real rate_per_hz = TWO_POW_32 / SAMPLE_RATE;
    real base_period = 0.001;
    real omega = pll_bn / 0.7845;
    real omega_fll = fll_bn / 0.53;
    real slope = 1.0 / (1.0 - half_spacing);
    real subc_slope = 4.0 / (1.0 - 4.0 * real'(subc_spacing_default) / 256.0);
    settings.pll_k1 = COEF_W'(int'(2.4 * omega * rate_per_hz));
    settings.pll_k2 = COEF_W'(int'(1.1 * omega * omega * base_period * rate_per_hz * 256.0));
    settings.pll_k3 = COEF_W'(int'(omega * omega * omega * base_period * base_period * rate_per_hz * 32768.0));
    settings.fll_k1 = COEF_W'(int'(1.414 * omega_fll * rate_per_hz));
    settings.fll_k2 = COEF_W'(int'(omega_fll * omega_fll * base_period * rate_per_hz * 128.0));
    settings.dll_k1 = COEF_W'(int'(32.0 * dll_bn * rate_per_hz / slope));
    settings.sll_k1 = COEF_W'(int'(4.0 * sll_bandwidth * base_period * 2097152.0 / subc_slope));
    settings.coherent_epochs = 4'd1;
    settings.lock_count = 8'(lock_count);
    settings.cn0_lock_min = CN0_W'(int'(cn0_min_dbhz * 256.0));
    settings.reacquire = 1'b0;
    return settings;
  endfunction

  // Engine reset alone while the lanes keep running
  task automatic engine_reset_begin(int cycles);
    note($sformatf("engine reset for %0d cycles at sample %0d", cycles, sample_now));
    @(posedge clk);
    engine_rst_n <= 1'b0;
    @(posedge clk);
    forget_engine();
    repeat (cycles - 1) @(posedge clk);
  endtask

  task automatic engine_reset_end();
    engine_rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Drop what the engine held: accepted dumps, its state and its counters
  function automatic void forget_engine();
    bit queued[NUM_CHANNELS];
    for (int ch = 0; ch < NUM_CHANNELS; ch++) queued[ch] = 1'b0;
    foreach (event_queue[i]) queued[int'(event_queue[i].lane)*CHANNELS_PER_LANE+int'(event_queue[i].slot)] = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      while (pending[ch].size() != 0 && !queued[ch]) void'(pending[ch].pop_front());
      while (pending[ch].size() > 1) void'(pending[ch].pop_front());
      if (!queued[ch]) dump_slot_full[ch] = 1'b0;
      model_ops[ch].delete();
      reference[ch] = new();
      expected_losses[ch] = 0;
      seen_losses[ch] = 0;
      last_update_sample[ch] = -1;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expected_requests[ch].delete();
      seen_requests[ch].delete();
      expected_loss_events[ch].delete();
      seen_loss_events[ch].delete();
    end
    sync_jobs.delete();
    sync_out.delete();
    rd_delay.delete();
    rd_data.delete();
    loss_log.delete();
    loss_cycle.delete();
    discards_total = 0;
    pulse_count = 0;
    accepted_items = 0;
    sync_found_total = 0;
    sync_failed_total = 0;
    sync_stale_total = 0;
    sync_event_count = 0;
    sync_log.delete();
  endfunction

  // Quiet ports during an engine reset and in the cycle it ends
  always @(posedge clk) begin
    if (rst_n && (!engine_rst_n || !engine_reset_seen)) begin
      check(!dump_events.ready && !loop_cmds.ready, "engine ready during or right after reset");
      check(!loop_update.valid && !track_records.valid && !loss_events.valid,
            "engine output valid during or right after reset");
    end
    engine_reset_seen <= engine_rst_n;
  end

  // Channel start as the manager does it: lane start plus engine init
  task automatic start_channel(int ch, longint start_at, real code_error_chips, real doppler_error_hz,
                               real phase_error_cycles, bit sub_dump, loop_cfg_t loop_config);
    loop_cmd_t command;
    longint code_q32;
    longint carr_q32;
    int carr_rate;
    int unsigned code_rate;
    real true_code_at_start;
    real doppler;

    // Replica from the acquisition estimate
    channel_gen[ch] = channel_gen[ch] + 1'b1;
    true_code_at_start = channel[ch].true_code(start_at);
    code_q32 = longint'((true_code_at_start + code_error_chips) * TWO_POW_32);
    carr_q32 = longint'((channel[ch].true_carrier(start_at) - phase_error_cycles) * TWO_POW_32);
    doppler = channel[ch].true_doppler(start_at) + doppler_error_hz;
    carr_rate = int'(doppler / SAMPLE_RATE * TWO_POW_32);
    code_rate = int'(($floor(((CHIP_RATE_HZ + doppler * CHIP_RATE_HZ / CARRIER_HZ) / SAMPLE_RATE) * TWO_POW_32)));

    start_pending[ch] = 1'b1;
    start_sample[ch] = start_at;
    start_code[ch] = code_q32;
    start_carr[ch] = carr_q32;
    start_carr_rate[ch] = carr_rate;
    start_code_rate[ch] = code_rate;
    start_secondary[ch] = known_secondary ? channel[ch].true_secondary_index(start_at) :
        channel[ch].rng.range(0, SECONDARY_LEN - 1);
    start_sub_dump[ch] = sub_dump;

    command = '0;
    command.kind = LOOP_ITEM_INIT;
    command.channel = channel_t'(ch);
    command.gen = channel_gen[ch];
    command.start_sample = sample_n_t'(start_at);
    command.antenna = '0;
    command.carr_rate = carr_rate;
    command.code_rate = code_rate;
    command.sec_code = code_of(ch);
    command.cfg = loop_config;
    command_queue.push_back(command);
    coherent_i[ch] = 0.0;
    coherent_q[ch] = 0.0;
    note($sformatf(
         "start channel %0d gen %0d at sample %0d, code error %.3f chip, Doppler error %.1f Hz",
         ch,
         channel_gen[ch],
         start_at,
         code_error_chips,
         doppler_error_hz
         ));
  endtask

  // Host rates for a streaming channel, in force from the given sample
  task automatic send_rates(int ch, int carr_rate, int unsigned code_rate, longint apply_at);
    loop_cmd_t command = '0;
    command.kind = LOOP_ITEM_RATES;
    command.channel = channel_t'(ch);
    command.gen = channel_gen[ch];
    command.start_sample = sample_n_t'(apply_at);
    command.carr_rate = carr_rate;
    command.code_rate = code_rate;
    command_queue.push_back(command);
  endtask

  task automatic stop_channel(int ch, longint stop_at);
    loop_cmd_t command = '0;
    command.kind = LOOP_ITEM_STOP;
    command.channel = channel_t'(ch);
    command.gen = channel_gen[ch];
    command_queue.push_back(command);
    stop_pending[ch] = 1'b1;
    stop_sample[ch]  = stop_at;
    note($sformatf("stop channel %0d gen %0d at sample %0d", ch, channel_gen[ch], stop_at));
  endtask

  // Waiting
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic run_until_sample(longint target);
    warp_limit = target;
    while (sample_now < target) @(posedge clk);
  endtask

  task automatic wait_dumps(int ch, int count);
    int start_count = dump_log[ch].size();
    while (dump_log[ch].size() < start_count + count) @(posedge clk);
  endtask

  // Wait for every dump to be answered, then check none is left
  task automatic drain(longint limit_cycles);
    longint start_cycle = cycle_count;
    bit busy = 1'b1;
    lanes_frozen = 1'b1;
    while (busy && cycle_count - start_cycle < limit_cycles) begin
      @(posedge clk);
      busy = event_queue.size() != 0 || command_queue.size() != 0 ||
          (!sync_hold && (sync_jobs.size() != 0 || sync_out.size() != 0));
      for (int ch = 0; ch < NUM_CHANNELS; ch++) if (pending[ch].size() != 0) busy = 1'b1;
    end
    repeat (64) @(posedge clk);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      foreach (pending[ch][i])
      check(1'b0, $sformatf(
            "channel %0d dump at sample %0d left with update %0b record %0b",
            ch,
            pending[ch][i].sample,
            pending[ch][i].got_update,
            pending[ch][i].got_record
            ));
      check(expected_losses[ch] == seen_losses[ch], $sformatf(
            "channel %0d loss events %0d, expected %0d", ch, seen_losses[ch], expected_losses[ch]));
      check(expected_requests[ch].size() == 0 && seen_requests[ch].size() == 0, $sformatf(
            "channel %0d sync requests unmatched: %0d expected, %0d seen",
            ch,
            expected_requests[ch].size(),
            seen_requests[ch].size()
            ));
    end
    check(event_queue.size() == 0, $sformatf("%0d dump events never accepted", event_queue.size()));
    check(command_queue.size() == 0, $sformatf("%0d loop commands never accepted", command_queue.size()));
    check(int'(status.loss_count) == loss_log.size() % 65536, $sformatf(
          "loss_count %0d, loss events %0d", status.loss_count, loss_log.size()));
    check(pulse_count == loss_log.size(), $sformatf("loss pulses %0d, loss events %0d", pulse_count, loss_log.size()));
    check(status.item_count == 32'(accepted_items), $sformatf(
          "item_count %0d, items accepted %0d", status.item_count, accepted_items));
    check(int'(status.discard_count) == discards_total % 65536, $sformatf(
          "discard_count %0d, discarded records %0d", status.discard_count, discards_total));
    check(
        int'(status.sync_found_count) == sync_found_total && int'(status.sync_failed_count) == sync_failed_total &&
          int'(status.sync_stale_count) == sync_stale_total,
        $sformatf(
        "sync counts found %0d failed %0d stale %0d, expected %0d %0d %0d",
        status.sync_found_count,
        status.sync_failed_count,
        status.sync_stale_count,
        sync_found_total,
        sync_failed_total,
        sync_stale_total
        ));
    check(sync_event_count == sync_found_total + sync_failed_total, $sformatf(
          "sync events %0d, results found or failed %0d", sync_event_count, sync_found_total + sync_failed_total));
    if (sync_log.size() != 0) check(status.sync_last == sync_log[$], "sync_last is not the last result");
  endtask

  // Summary line
  task automatic finish();
    note($sformatf(
         "dumps %0d, updates %0d, records %0d, discarded %0d, late %0d, worst latency %0d cycles",
         dumps_total,
         updates_total,
         records_total,
         discards_total,
         late_updates,
         max_latency_cycles
         ));
    note($sformatf(
         "worst pll_disc error %0d LSB, dll_disc error %0d LSB, cn0 error %0d LSB",
         pll_disc_worst,
         dll_disc_worst,
         cn0_worst
         ));
    $display("%s: %0d passed, %0d failed", test_name, pass_count, fail_count);
    // Raise the error after the count, because one error ends a Verilator run
    if (fail_count != 0) $error("%s: %0d checks failed", test_name, fail_count);
    $finish;
  endtask

endmodule
