// Search job queue proof harness

module kg_mgr_jobs_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int DEPTH   = 3,
    localparam int TALLY_W = $clog2(DEPTH + 2) + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       host_valid,
    input acq_job_t                   host_data,
    input logic                       acq_ready,
    input logic                       reacq_valid,
    input acq_job_t                   reacq_job,
    input logic                       reacq_reuse,
    input sample_n_t                  reacq_window,
    input acq_banks_t                 banks,
    input logic                       reacq_waiting,
    input logic       [ANTENNA_W-1:0] reacq_antenna,
    input logic       [          2:0] noncoh_count,
    input logic                       watch_host,
    input logic                       watch_reacq
);

  kg_stream_if #(.T(acq_job_t)) host_jobs ();
  kg_stream_if #(.T(acq_job_t)) acq_jobs ();

  logic                      reacq_ready;
  logic                      reacq_slot;
  logic                      capture_fresh;
  logic      [ANTENNA_W-1:0] capture_antenna;
  acq_hint_t                 hint;
  logic      [          3:0] level;
  logic      [  COUNT_W-1:0] refused_count;
  logic                      refused_event;
  logic                      started = 1'b0;
  logic                      host_push;
  logic                      queue_pop;
  logic                      reacq_take;
  logic                      take;
  logic                      host_take;
  logic                      reacq_out;
  logic                      host_pick;
  logic                      reacq_pick;
  logic      [  TALLY_W-1:0] pushed;
  logic      [  TALLY_W-1:0] taken;
  logic                      host_armed;
  logic      [  TALLY_W-1:0] host_index;
  logic                      host_done;
  acq_job_t                  host_copy;
  logic                      reacq_armed;
  logic                      reacq_done;
  logic                      reacq_fresh;
  acq_job_t                  reacq_copy;
  logic                      reacq_copy_reuse;
  sample_n_t                 reacq_copy_window;
  acq_job_t                  reacq_rebuilt;
  logic                      window_match;
  logic                      host_held;
  logic                      reacq_held;
  logic                      offer_held;
  acq_job_t                  offer_data;

  assign host_jobs.valid = host_valid;
  assign host_jobs.data  = host_data;
  assign acq_jobs.ready  = acq_ready;

  kg_mgr_jobs #(
      .DEPTH(DEPTH)
  ) u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_jobs          (host_jobs),
      .acq_jobs           (acq_jobs),
      .reacq_valid        (reacq_valid),
      .reacq_ready        (reacq_ready),
      .reacq_job          (reacq_job),
      .reacq_reuse        (reacq_reuse),
      .reacq_window       (reacq_window),
      .banks              (banks),
      .reacq_waiting      (reacq_waiting),
      .reacq_antenna      (reacq_antenna),
      .reacq_slot         (reacq_slot),
      .capture_fresh      (capture_fresh),
      .capture_antenna_out(capture_antenna),
      .noncoh_count       (noncoh_count),
      .hint               (hint),
      .level              (level),
      .refused_count      (refused_count),
      .refused_event      (refused_event)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Offer a reacquisition job as the channel manager does, held until taken and only while the
  // manager reports a reacquisition waiting, with a reuse job asking for no new snapshot
  logic reacq_stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) reacq_stalled <= 1'b0;
    else reacq_stalled <= reacq_valid && !reacq_ready;
  end

  always_comb begin
    if (rst_n && reacq_valid) assume (reacq_waiting);
    if (rst_n && reacq_stalled) assume (reacq_valid);
    if (reacq_valid && reacq_reuse) assume (!reacq_job.new_snapshot);
  end

  // Tell host jobs from reacquisition jobs by their reacq bit, and mark each followed job by
  // the low bit of its generation
  // The queue never looks at either field, so the marks stand for any job.
  assign host_push  = host_jobs.valid && host_jobs.ready && u_jobs.queue_push_ready;
  assign queue_pop  = u_jobs.queue_pop;
  assign reacq_take = reacq_valid && reacq_ready;
  assign take       = acq_jobs.valid && acq_jobs.ready;
  assign host_take  = take && !acq_jobs.data.reacq;
  assign reacq_out  = take && acq_jobs.data.reacq;
  assign host_pick  = host_push && watch_host && !host_armed;
  assign reacq_pick = reacq_take && watch_reacq && !reacq_armed;

  always_comb begin
    if (host_valid) assume (!host_data.reacq && host_data.gen[0] == host_pick);
    if (reacq_valid) assume (reacq_job.reacq && reacq_job.gen[0] == reacq_pick);
  end

  // Count host jobs and follow the marked ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      taken  <= '0;
    end else begin
      if (host_push) pushed <= pushed + 1'b1;
      if (host_take) taken <= taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_armed  <= 1'b0;
      host_done   <= 1'b0;
      reacq_armed <= 1'b0;
      reacq_done  <= 1'b0;
      reacq_fresh <= 1'b0;
    end else begin
      if (host_pick) begin
        host_armed <= 1'b1;
        host_index <= pushed;
      end
      if (host_take && acq_jobs.data.gen[0]) host_done <= 1'b1;
      if (reacq_pick) reacq_armed <= 1'b1;
      if (reacq_out && acq_jobs.data.gen[0]) reacq_done <= 1'b1;
      reacq_fresh <= reacq_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (host_pick) host_copy <= host_data;
    if (reacq_pick) begin
      reacq_copy        <= reacq_job;
      reacq_copy_reuse  <= reacq_reuse;
      reacq_copy_window <= reacq_window;
    end
  end

  // Build the full search that a reuse job becomes
  always_comb begin
    reacq_rebuilt = reacq_copy;
    reacq_rebuilt.new_snapshot = 1'b1;
    reacq_rebuilt.first_block = '0;
    reacq_rebuilt.last_block = ACQ_BLOCK_W'(ACQ_BLOCKS - 1);
  end

  assign window_match = banks.frozen_valid && (banks.frozen_antenna == reacq_copy.antenna) &&
      (banks.frozen_last_n0 == reacq_copy_window);

  // Follow the job held for the engine and the offer of the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_held  <= 1'b0;
      reacq_held <= 1'b0;
      offer_held <= 1'b0;
    end else begin
      if (queue_pop || reacq_take) begin
        host_held  <= queue_pop;
        reacq_held <= reacq_take;
      end else if (take) begin
        host_held  <= 1'b0;
        reacq_held <= 1'b0;
      end
      offer_held <= acq_jobs.valid && !acq_ready;
    end
  end

  always_ff @(posedge clk) offer_data <= acq_jobs.data;

  // Check that every job leaves once, host jobs in their order and unchanged, a reacquisition job
  // next as taken or rebuilt, and that no host job is loaded while a reacquisition waits
  always_comb begin
    if (started && rst_n) begin
      if (offer_held) begin
        a_offer_held : assert (acq_jobs.valid && acq_jobs.data == offer_data);
      end
      if (acq_jobs.valid) begin
        a_offer_loaded : assert (host_held || reacq_held);
      end
      if (queue_pop || reacq_take) begin
        a_load_free : assert (!(host_held || reacq_held) || take);
      end
      a_host_behind : assert (TALLY_W'(pushed - taken) <= TALLY_W'(DEPTH + 1));
      if (host_take && acq_jobs.data.gen[0]) begin
        a_host_place : assert (host_armed && !host_done && taken == host_index);
      end
      if (host_take && acq_jobs.data.gen[0]) begin
        a_host_data : assert (acq_jobs.data == host_copy);
      end
      if (host_take && host_armed && !host_done && taken == host_index) begin
        a_host_present : assert (acq_jobs.data.gen[0]);
      end
      if (reacq_out && acq_jobs.data.gen[0]) begin
        a_reacq_once : assert (reacq_armed && !reacq_done);
      end
      if (reacq_armed && !reacq_done) begin
        a_reacq_next : assert (acq_jobs.valid || (reacq_fresh && reacq_copy_reuse));
      end
      if (reacq_armed && !reacq_done && acq_jobs.valid) begin
        a_reacq_job :
        assert (acq_jobs.data == reacq_copy ||
                              (reacq_copy_reuse && acq_jobs.data == reacq_rebuilt));
      end
      if (reacq_fresh && reacq_copy_reuse && window_match) begin
        a_reuse_kept : assert (acq_jobs.valid && acq_jobs.data == reacq_copy);
      end
      if (reacq_armed && !reacq_done && reacq_copy_reuse && acq_jobs.valid &&
          !acq_jobs.data.new_snapshot && !offer_held) begin
        a_reuse_window : assert (window_match);
      end
      if (queue_pop) begin
        a_host_after_reacq : assert (!reacq_valid && !reacq_waiting && acq_ready);
      end
      if (reacq_slot) begin
        a_reacq_slot :
        assert (acq_ready && !acq_jobs.valid && !reacq_valid && !host_held && !reacq_held);
      end
    end
  end

  // Place every job held in the queue or the output register
  // These invariants make the data check inductive.
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic [TALLY_W-1:0] host_ahead;

  assign host_ahead = TALLY_W'(host_index - taken - TALLY_W'(host_held));

  always_comb begin
    if (started && rst_n) begin
      a_queue_level : assert (u_jobs.queue_level <= LEVEL_W'(DEPTH));
      a_queue_read_ptr : assert (int'(u_jobs.u_queue.read_ptr) < DEPTH);
      a_queue_pointers :
      assert ((int'(u_jobs.u_queue.read_ptr) + int'(u_jobs.queue_level)) % DEPTH ==
              int'(u_jobs.u_queue.write_ptr));
      a_host_tally :
      assert (TALLY_W'(pushed - taken) == TALLY_W'(u_jobs.queue_level) + TALLY_W'(host_held));
      a_held_one : assert (!(host_held && reacq_held));
      a_held_valid : assert ((host_held || reacq_held) == u_jobs.out_valid);
      if (host_held) begin
        a_host_kind : assert (!u_jobs.out_job.reacq);
      end
      if (reacq_held) begin
        a_reacq_kind : assert (u_jobs.out_job.reacq);
      end
      if (u_jobs.offered) begin
        a_offered_valid : assert (u_jobs.out_valid);
      end
      if (offer_held) begin
        a_offer_copy : assert (u_jobs.offered && offer_data == u_jobs.out_job);
      end
      if (u_jobs.out_reuse) begin
        a_reuse_held : assert (reacq_held);
      end
      a_host_done_armed : assert (!host_done || host_armed);
      a_reacq_done_armed : assert (!reacq_done || reacq_armed);
      if (host_armed) begin
        a_host_copy_mark : assert (host_copy.gen[0] && !host_copy.reacq);
      end
      if (reacq_armed) begin
        a_reacq_copy_mark : assert (reacq_copy.gen[0] && reacq_copy.reacq);
      end
      if (reacq_armed && reacq_copy_reuse) begin
        a_reacq_copy_reuse : assert (!reacq_copy.new_snapshot);
      end
      if (reacq_fresh) begin
        a_reacq_fresh : assert (reacq_armed && !reacq_done && reacq_held);
      end
      if (host_armed && !host_done) begin
        a_host_counted :
        assert (host_ahead < TALLY_W'(u_jobs.queue_level) || (host_held && host_index == taken));
      end
      if (host_held && u_jobs.out_job.gen[0]) begin
        a_host_out :
        assert (host_armed && !host_done && host_index == taken && u_jobs.out_job == host_copy);
      end
      if (host_held && host_armed && !host_done && host_index == taken) begin
        a_host_out_marked : assert (u_jobs.out_job.gen[0]);
      end
      if (reacq_held && u_jobs.out_job.gen[0]) begin
        a_reacq_out :
        assert (reacq_armed && !reacq_done &&
                (u_jobs.out_job == reacq_copy || (reacq_copy_reuse && u_jobs.out_job == reacq_rebuilt)));
      end
      if (reacq_held && u_jobs.out_job.gen[0] && u_jobs.out_reuse) begin
        a_reacq_out_window :
        assert (reacq_copy_reuse && u_jobs.out_job == reacq_copy &&
                                     u_jobs.out_window == reacq_copy_window);
      end
      if (reacq_armed && !reacq_done) begin
        a_reacq_held : assert (reacq_held && u_jobs.out_job.gen[0]);
      end
    end
  end

  // Find the followed host job in its queue slot and no other
  for (genvar k = 0; k < DEPTH; k++) begin : g_slot
    logic [PTR_W-1:0] slot;
    acq_job_t entry;

    always_comb begin
      slot  = PTR_W'((int'(u_jobs.u_queue.read_ptr) + k) % DEPTH);
      entry = u_jobs.u_queue.entries[slot];
      if (started && rst_n && k < int'(u_jobs.queue_level)) begin
        a_slot_host : assert (!entry.reacq);
        if (entry.gen[0]) begin
          a_slot_marked :
          assert (host_armed && !host_done && host_ahead == TALLY_W'(k) && entry == host_copy);
        end
        if (host_armed && !host_done && host_ahead == TALLY_W'(k)) begin
          a_slot_followed : assert (entry.gen[0]);
        end
      end
    end
  end

endmodule
