// Loop engine checker

/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only the fields its properties name
module kg_loop_engine_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int DUMP_RD_LATENCY = 2,
    parameter int BEAT            = 16,
    parameter int LATENCY_LIMIT   = 384
) (
    input logic                clk,
    input logic                rst_n,
    input logic                slot_start,
    input sample_n_t           sample_n,
    input logic                dump_valid,
    input logic                dump_ready,
    input dump_event_t         dump_data,
    input logic                cmd_valid,
    input logic                cmd_ready,
    input loop_cmd_t           cmd_data,
    input logic                rd_req,
    input logic                rd_rvalid,
    input logic                update_valid,
    input logic                update_ready,
    input lane_t               update_lane,
    input slot_t               update_slot,
    input gen_t                update_gen,
    input sample_n_t           update_apply_sample,
    input loop_update_t        update_payload,
    input logic                record_valid,
    input logic                record_ready,
    input entry_t              record_data,
    input logic                loss_valid,
    input logic                loss_ready,
    input loss_event_t         loss_data,
    input logic                result_valid,
    input logic                result_ready,
    input logic                request_valid,
    input logic                request_ready,
    input sync_req_t           request_data,
    input logic                beat_start,
    input logic         [15:0] apply_delay,
    input logic         [ 3:0] phase,
    input logic                divide_out_valid
);

  localparam int QUEUE_DEPTH = 32;
  localparam int INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int TIME_W = 32;
  localparam int SUBC_RESULT_PHASE = 11;
  localparam int CODE_RESULT_PHASE = 13;

  typedef struct packed {
    channel_t          channel;
    gen_t              gen;
    sample_n_t sample;
    logic              live;
    logic [TIME_W-1:0] accept_time;
  } expect_t;

  logic dump_take;
  logic cmd_take;
  logic result_take;
  channel_t recent_dump[2];
  logic [1:0] recent_valid;
  logic any_take;
  logic update_fire;
  logic record_fire;
  logic dump_live;
  channel_t dump_channel;
  track_record_t record;
  logic [TIME_W-1:0] cycle;
  logic backpressure;
  logic time_running;

  expect_t record_queue[QUEUE_DEPTH];
  expect_t update_queue[QUEUE_DEPTH];
  logic [INDEX_W:0] record_head;
  logic [INDEX_W:0] record_tail;
  logic [INDEX_W:0] update_head;
  logic [INDEX_W:0] update_tail;
  expect_t record_expect;
  expect_t update_expect;
  logic record_pending;
  logic update_pending;

  gen_t gen_table[MAX_CHANNELS];
  logic [MAX_CHANNELS-1:0] active_table;

  assign dump_take = dump_valid && dump_ready;
  assign cmd_take = cmd_valid && cmd_ready;
  assign result_take = result_valid && result_ready;
  assign any_take = dump_take || cmd_take || result_take;
  assign update_fire = update_valid && update_ready;
  assign record_fire = record_valid && record_ready;
  assign dump_channel = {dump_data.lane, dump_data.slot};
  assign dump_live    = (dump_channel < CHANNEL_W'(NUM_CHANNELS)) && active_table[dump_channel] &&
      (gen_table[dump_channel] == dump_data.gen);
  assign record = track_record_t'(record_data);

  assign record_pending = record_head != record_tail;
  assign update_pending = update_head != update_tail;
  assign record_expect = record_queue[record_head[INDEX_W-1:0]];
  assign update_expect = update_queue[update_head[INDEX_W-1:0]];

  // Reference generation table, in acceptance order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_table <= '0;
      for (int channel = 0; channel < MAX_CHANNELS; channel++) gen_table[channel] <= '0;
    end else if (cmd_take && cmd_data.channel < CHANNEL_W'(NUM_CHANNELS)) begin
      if (cmd_data.kind == LOOP_ITEM_INIT) begin
        active_table[cmd_data.channel] <= 1'b1;
        gen_table[cmd_data.channel]    <= cmd_data.gen;
      end else if (cmd_data.kind == LOOP_ITEM_STOP) begin
        active_table[cmd_data.channel] <= 1'b0;
        gen_table[cmd_data.channel]    <= cmd_data.gen;
      end
    end
  end

  // Expected records and updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= '0;
      record_head  <= '0;
      record_tail  <= '0;
      update_head  <= '0;
      update_tail  <= '0;
      backpressure <= 1'b0;
      time_running <= 1'b0;
    end else begin
      cycle <= cycle + 1'b1;
      if (slot_start) time_running <= 1'b1;
      if (dump_take) begin
        record_queue[record_tail[INDEX_W-1:0]] <= '{dump_channel, dump_data.gen, dump_data.sample, dump_live, cycle};
        record_tail <= record_tail + 1'b1;
        if (dump_live) begin
          update_queue[update_tail[INDEX_W-1:0]] <= '{dump_channel, dump_data.gen, dump_data.sample, 1'b1, cycle};
          update_tail <= update_tail + 1'b1;
        end
      end
      if (record_fire) record_head <= record_head + 1'b1;
      if (update_fire) update_head <= update_head + 1'b1;

      // Latency bound holds only while the outputs are taken
      if ((update_valid && !update_ready) || (record_valid && !record_ready) || (loss_valid && !loss_ready)) begin
        backpressure <= 1'b1;
      end else if (!record_pending && !update_pending) begin
        backpressure <= 1'b0;
      end
    end
  end

  // Take items only at beat starts, one per beat
  a_take_at_beat_start :
  assert property (@(posedge clk) disable iff (!rst_n) any_take |-> phase == '0);

  a_take_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({dump_take, cmd_take, result_take}));

  // Take a waiting command ahead of a sync result, and a sync result ahead of a dump
  a_cmd_first :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !dump_take && !result_take);

  a_result_before_dump :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !dump_take);

  // Dumps of one channel at least three beats apart, which the coherent sums rely on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else if (beat_start) begin
      recent_valid   <= {recent_valid[0], dump_take};
      recent_dump[0] <= dump_channel;
      recent_dump[1] <= recent_dump[0];
    end
  end

  a_dump_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dump_take |->
      !(recent_valid[0] && recent_dump[0] == dump_channel) && !(recent_valid[1] && recent_dump[1] == dump_channel));

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && request_valid && !request_ready |=> request_valid &&
      $stable(
      request_data
  ));

  a_request_count :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |->
      request_data.count != '0 && request_data.count <= SYNC_COUNT_W'(SYNC_MAX_SIGNS) &&
      request_data.start_idx < SEC_IDX_W'(SECONDARY_LEN));

  a_take_interval :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && any_take |=> !any_take [* (BEAT - 1)]);

  // Dump slot read latency
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> ##DUMP_RD_LATENCY rd_rvalid);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid |-> $past(rd_req, DUMP_RD_LATENCY));

  // Divider results land in their fixed phases
  a_divide_phase :
  assert property (@(posedge clk) disable iff (!rst_n) divide_out_valid |->
      phase == 4'(SUBC_RESULT_PHASE) || phase == 4'(CODE_RESULT_PHASE));

  // Hold outputs until taken
  a_update_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && update_valid && !update_ready |=> update_valid && $stable(
      {update_lane, update_slot, update_gen, update_apply_sample, update_payload}
  ));

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && record_valid && !record_ready |=> record_valid && $stable(
      record_data
  ));

  a_loss_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && loss_valid && !loss_ready |=> loss_valid && $stable(
      loss_data
  ));

  // Nothing leaves without a dump behind it
  a_record_expected :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record_pending);

  a_update_expected :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> update_pending);

  // Records in acceptance order, discarded exactly for stale dumps
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid && record_pending |->
      record.channel == 8'(record_expect.channel) && record.gen == record_expect.gen &&
      {record.sample_hi, record.sample_lo} == record_expect.sample &&
      record.flags[FLAG_DISCARDED] == !record_expect.live &&
      (record.entry_type == ENTRY_TYPE_TRACK || (record_expect.live && record.entry_type == ENTRY_TYPE_DUMP)));

  // Updates only for live dumps, in order, D samples on or later under host rates
  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid && update_pending |->
      {update_lane, update_slot} == update_expect.channel && update_gen == update_expect.gen &&
      update_apply_sample - update_expect.sample >= SAMPLE_N_W'(apply_delay) &&
      update_apply_sample - update_expect.sample < SAMPLE_N_W'(apply_delay) + SAMPLE_N_W'(SAMPLE_RATE_HZ / 1000));

  // Latency from acceptance
  a_record_latency :
  assert property (@(posedge clk) disable iff (!rst_n) record_pending && !backpressure |->
      cycle - record_expect.accept_time <= TIME_W'(LATENCY_LIMIT));

  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n) update_pending && !backpressure |->
      cycle - update_expect.accept_time <= TIME_W'(LATENCY_LIMIT));

  // Update leaves before its apply sample, modulo the counter
  sample_n_t apply_lead;
  assign apply_lead = update_apply_sample - sample_n;

  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) update_fire && time_running |->
      apply_lead != '0 && !apply_lead[SAMPLE_N_W-1]);

  // Loss events only for live dumps
  a_loss_channel :
  assert property (@(posedge clk) disable iff (!rst_n) loss_valid |-> loss_data.channel < CHANNEL_W'(NUM_CHANNELS));

  // Outputs quiet after reset
  a_quiet_after_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !update_valid && !record_valid && !loss_valid && !request_valid);

  // Send an update in every loop state
  c_state_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) update_fire && update_payload.status.state == TRACK_PULL_IN);

  c_state_locked :
  cover property (@(posedge clk) disable iff (!rst_n) update_fire && update_payload.status.state == TRACK_LOCKED);

  c_state_lost :
  cover property (@(posedge clk) disable iff (!rst_n) update_fire && update_payload.status.state == TRACK_LOST);

  c_loss_event :
  cover property (@(posedge clk) disable iff (!rst_n) loss_valid && loss_ready);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
