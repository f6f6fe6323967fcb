// Host event queue

module kg_mgr_events
  import kg_pkg::*;
  import kg_csr_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       result_valid,
    output logic                       result_ready,
    input  mgr_event_t                 result_event,
    input  logic                       lost_valid,
    input  mgr_event_e                 lost_kind,
    input  channel_t                   lost_channel,
    input  gen_t                       lost_gen,
    input  logic                       decide_valid,
    input  mgr_event_e                 decide_kind,
    input  channel_t                   decide_channel,
    input  gen_t                       decide_gen,
    input  logic                       notch_valid,
    output logic                       notch_ready,
    input  notch_event_t               notch_event,
    input  logic                       notch_drop,
    input  logic                       pop,
    output logic                       head_valid,
    output mgr_event_t                 head,
    output logic         [COUNT_W-1:0] drop_count,
    output logic                       push_event,
    output logic                       push_notch
);

  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    mgr_event_e kind;
    channel_t   channel;
    gen_t       gen;
  } short_event_t;

  // Holding registers, one per source
  logic                       lost_held;
  short_event_t               lost_hold;
  logic                       decide_held;
  short_event_t               decide_hold;
  logic                       result_held;
  mgr_event_t                 result_hold;
  logic                       notch_held;
  notch_event_t               notch_hold;

  logic                       take_lost;
  logic                       take_decide;
  logic                       take_result;
  logic                       take_notch;
  logic                       push_valid;
  logic                       push_ready;
  mgr_event_t                 push_data;
  logic                       drop_lost;
  logic                       drop_decide;
  // The level is reported through head_valid only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [LEVEL_W-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_ready = rst_n && !result_held;
  assign notch_ready = rst_n && !notch_held;

  // Pick one holding register per cycle, loss first and notch last
  assign take_lost = lost_held;
  assign take_decide = decide_held && !lost_held;
  assign take_result = result_held && !lost_held && !decide_held;
  assign take_notch = notch_held && !lost_held && !decide_held && !result_held;
  assign push_valid = lost_held || decide_held || result_held || notch_held;

  always_comb begin
    push_data = '0;
    if (take_lost) begin
      push_data.kind = lost_hold.kind;
      push_data.channel = lost_hold.channel;
      push_data.gen = lost_hold.gen;
    end else if (take_decide) begin
      push_data.kind = decide_hold.kind;
      push_data.channel = decide_hold.channel;
      push_data.gen = decide_hold.gen;
    end else if (take_result) begin
      push_data = result_hold;
    end else begin
      push_data.kind = MGR_EVENT_NOTCH;
      push_data.channel = channel_t'({notch_hold.antenna, notch_hold.unit});
      push_data.gen = gen_t'(notch_hold.notching);
      push_data.result.n0 = notch_hold.sample_n;
    end
  end

  // A source that fires into a full holding register loses its event, which is counted
  assign drop_lost   = lost_valid && lost_held && !take_lost;
  assign drop_decide = decide_valid && decide_held && !take_decide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_held   <= 1'b0;
      decide_held <= 1'b0;
      result_held <= 1'b0;
      notch_held  <= 1'b0;
    end else begin
      if (lost_valid && (!lost_held || take_lost)) lost_held <= 1'b1;
      else if (take_lost) lost_held <= 1'b0;
      if (decide_valid && (!decide_held || take_decide)) decide_held <= 1'b1;
      else if (take_decide) decide_held <= 1'b0;
      if (result_valid && result_ready) result_held <= 1'b1;
      else if (take_result) result_held <= 1'b0;
      if (notch_valid && notch_ready) notch_held <= 1'b1;
      else if (take_notch) notch_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lost_valid && (!lost_held || take_lost))
      lost_hold <= '{kind: lost_kind, channel: lost_channel, gen: lost_gen};
    if (decide_valid && (!decide_held || take_decide)) begin
      decide_hold <= '{kind: decide_kind, channel: decide_channel, gen: decide_gen};
    end
    if (result_valid && result_ready) result_hold <= result_event;
    if (notch_valid && notch_ready) notch_hold <= notch_event;
  end

  // Queue to the host
  mgr_event_t queue_head;

  kg_sync_fifo #(
      .WIDTH($bits(mgr_event_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (queue_head),
      .level     (level)
  );

  // Show zero while the queue is empty, because its storage has no reset
  assign head = head_valid ? queue_head : '0;

  // Count drops, the front end's own notch drops included
  logic [2:0] drops;

  assign drops = 3'(drop_lost) + 3'(drop_decide) + 3'(push_valid && !push_ready) + 3'(notch_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
      push_event <= 1'b0;
      push_notch <= 1'b0;
    end else begin
      push_event <= push_valid && push_ready;
      push_notch <= take_notch && push_ready;
      if (int'(drop_count) + int'(drops) > COUNT_MAX) drop_count <= COUNT_W'(COUNT_MAX);
      else drop_count <= drop_count + COUNT_W'(drops);
    end
  end

endmodule
