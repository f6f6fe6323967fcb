// Channel manager checker

module kg_mgr_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 host_valid,
    input logic                                 host_ready,
    input logic                                 loss_ready,
    input logic         [NUM_CHANNELS-1:0]      active,
    input logic         [NUM_CHANNELS-1:0]      allocated,
    input logic         [NUM_CHANNELS-1:0]      reacq_pending,
    input logic         [NUM_CHANNELS-1:0]      reacq_search,
    input logic         [NUM_CHANNELS-1:0]      release_pending,
    input logic                                 job_valid,
    input logic                                 job_ready,
    input acq_job_t                             job_data,
    input logic                                 host_job_ready,
    input logic                                 result_ready,
    input logic                                 loss_current,
    input channel_t                             loss_channel,
    input logic                                 decide_new_gen,
    input channel_t                             decide_channel,
    input logic                                 reacq_pick,
    input channel_t                             reacq_channel,
    input logic         [NUM_CHANNELS-1:0]      reacq_eligible,
    input logic         [NUM_CHANNELS-1:0]      reacq_wait,
    input logic         [NUM_CHANNELS-1:0][3:0] retry_count,
    input logic         [             3:0]      retries,
    input logic                                 predict_bounce,
    input logic                                 search_done,
    input channel_t                             search_channel,
    input logic                                 result_release,
    input logic                                 window_changed,
    input logic                                 notch_valid,
    input logic                                 notch_ready,
    input notch_event_t                         notch_data,
    input logic                                 event_valid,
    input mgr_event_t                           event_head
);

  localparam int WAIT_W = $clog2(NUM_CHANNELS + 1);

  logic [NUM_CHANNELS-1:0] lost;
  logic [      WAIT_W-1:0] wait_picks[NUM_CHANNELS];

  // Hold jobs until taken
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && job_valid && !job_ready |=> job_valid && $stable(
      job_data
  ));

  // Hold notch events until taken
  a_notch_stable :
  assert property (@(posedge clk) disable iff (!rst_n) notch_valid && !notch_ready |=> notch_valid && $stable(
      notch_data
  ));

  // Refuse transfers in reset
  a_host_reset :
  assert property (@(posedge clk) !rst_n |=> !host_ready && !loss_ready && !host_job_ready && !result_ready && !job_valid);

  // Host jobs are always taken out of reset
  a_job_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> host_job_ready);

  // Channel state invariants
  a_active_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (active & ~allocated) == '0);

  a_pending_active :
  assert property (@(posedge clk) disable iff (!rst_n) ((reacq_pending | release_pending) & ~active) == '0);

  a_pending_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (reacq_pending & release_pending) == '0);

  a_search_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (reacq_pending & reacq_search) == '0);

  a_search_active :
  assert property (@(posedge clk) disable iff (!rst_n) (reacq_search & ~active) == '0);

  a_search_release :
  assert property (@(posedge clk) disable iff (!rst_n) (reacq_search & release_pending) == '0);

  // Mark each channel that has lost lock in its generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (decide_new_gen && int'(decide_channel) == c) lost[c] <= 1'b0;
        else if (loss_current && int'(loss_channel) == c) lost[c] <= 1'b1;
      end
    end
  end

  // The ownership proof assumes one loss per generation
  a_loss_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_current && int'(loss_channel) < NUM_CHANNELS |-> !lost[loss_channel]);

  // Wait for a new capture only while pending
  a_wait_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (reacq_wait & ~reacq_pending) == '0);

  // Serve an eligible reacquisition before any other channel is picked twice
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    always_ff @(posedge clk) begin
      if (!rst_n || !reacq_eligible[channel]) begin
        wait_picks[channel] <= '0;
      end else if (reacq_pick && int'(reacq_channel) != channel) begin
        wait_picks[channel] <= wait_picks[channel] + 1'b1;
      end
    end

    a_reacq_wait :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_picks[channel]) < NUM_CHANNELS);

    // Retry only below the count
    a_retry_limit :
    assert property (@(posedge clk) disable iff (!rst_n) retry_count[channel] == $past(
        retry_count[channel]
    ) + 1'b1 |-> $past(
        retry_count[channel]
    ) < $past(
        retries
    ));
  end

  // Event window reads zero while the queue is empty
  a_event_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !event_valid |-> event_head == '0);

  c_event_queue_emptied :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(event_valid));

  // Loss events are always taken
  a_loss_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> loss_ready);

  c_reacq_job :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && job_data.reacq);

  // Windows and blocks of reacquisition jobs
  logic job_full;
  logic failed_search;

  assign job_full = (job_data.first_block == '0) && (int'(job_data.last_block) == ACQ_BLOCKS - 1);
  assign failed_search = search_done && result_release && int'(search_channel) < NUM_CHANNELS &&
      reacq_search[search_channel];

  c_reuse_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_ready && job_data.reacq && !job_data.new_snapshot && !job_full);

  c_reuse_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_ready && job_data.reacq && !job_data.new_snapshot && job_full);

  c_fresh_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_ready && job_data.reacq && job_data.new_snapshot && !job_full);

  c_bounce :
  cover property (@(posedge clk) disable iff (!rst_n) predict_bounce);

  c_wait_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) window_changed && reacq_wait != '0);

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) failed_search && retry_count[search_channel] < retries);

  c_retry_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      failed_search && retries != '0 && retry_count[search_channel] == retries);

  c_stop_queued_reuse :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_new_gen && job_valid && job_data.reacq && !job_data.new_snapshot && job_data.channel == decide_channel);

  c_gen_change_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_new_gen && int'(decide_channel) < NUM_CHANNELS && reacq_search[decide_channel]);

endmodule
