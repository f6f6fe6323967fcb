// Search job queue checker

module kg_mgr_jobs_chk
  import kg_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       host_push,
    input acq_job_t   host_data,
    input logic       queue_pop,
    input logic       acq_valid,
    input logic       acq_ready,
    input acq_job_t   acq_data,
    input logic       reacq_valid,
    input logic       reacq_ready,
    input acq_job_t   reacq_job,
    input logic       reacq_reuse,
    input sample_n_t  reacq_window,
    input acq_banks_t banks,
    input logic       reacq_waiting,
    input logic       reacq_slot,
    input logic       out_valid,
    input logic       out_reuse,
    input logic       offered,
    input acq_job_t   out_job
);

  localparam int COPIES = 16;
  localparam int INDEX_W = $clog2(COPIES);

  acq_job_t copy[COPIES];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic take;
  logic reacq_load;
  logic host_held;
  logic reacq_held;
  logic reacq_fresh;
  acq_job_t reacq_copy;
  logic reacq_copy_reuse;
  sample_n_t reacq_copy_window;
  acq_job_t reacq_rebuilt;
  logic window_match;
  logic reuse_form;

  assign take = acq_valid && acq_ready;
  assign reacq_load = reacq_valid && reacq_ready;

  // Keep a copy of every host job taken into the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
    end else begin
      if (host_push) begin
        copy[write_index] <= host_data;
        write_index <= write_index + 1'b1;
      end
      if (take && host_held) read_index <= read_index + 1'b1;
    end
  end

  // Follow the job held for the engine and where it came from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_held   <= 1'b0;
      reacq_held  <= 1'b0;
      reacq_fresh <= 1'b0;
    end else begin
      if (queue_pop || reacq_load) begin
        host_held  <= queue_pop;
        reacq_held <= reacq_load;
      end else if (take) begin
        host_held  <= 1'b0;
        reacq_held <= 1'b0;
      end
      reacq_fresh <= reacq_load;
    end
  end

  always_ff @(posedge clk) begin
    if (reacq_load) begin
      reacq_copy        <= reacq_job;
      reacq_copy_reuse  <= reacq_reuse;
      reacq_copy_window <= reacq_window;
    end
  end

  // Form of a reuse job rebuilt as a full search of a new capture
  always_comb begin
    reacq_rebuilt = reacq_copy;
    reacq_rebuilt.new_snapshot = 1'b1;
    reacq_rebuilt.first_block = '0;
    reacq_rebuilt.last_block = ACQ_BLOCK_W'(ACQ_BLOCKS - 1);
  end

  assign window_match = banks.frozen_valid && (banks.frozen_antenna == reacq_copy.antenna) &&
      (banks.frozen_last_n0 == reacq_copy_window);
  assign reuse_form = reacq_held && reacq_copy_reuse && !acq_data.new_snapshot;

  // Hold the offered job until the engine takes it
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_data
  ));

  // Offer only a loaded job, and load none over a job not yet taken
  a_offer_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid |-> host_held || reacq_held);

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop || reacq_load |-> !(host_held || reacq_held) || take);

  // Offer every host job once, in order and unchanged, and never more than were pushed
  a_host_order :
  assert property (@(posedge clk) disable iff (!rst_n) take && host_held |-> acq_data == copy[read_index]);

  a_host_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      INDEX_W'(write_index - read_index) <= INDEX_W'(DEPTH + 1));

  // Offer a taken reacquisition job next, as taken or rebuilt from a reuse job
  a_reacq_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      reacq_held |-> acq_valid || (reacq_fresh && reacq_copy_reuse));

  a_reacq_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      reacq_held && acq_valid |-> acq_data == reacq_copy ||
      (reacq_copy_reuse && acq_data == reacq_rebuilt));

  // Offer a reuse job as taken while its window stands, and only on that window
  a_reuse_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      reacq_fresh && reacq_copy_reuse && window_match |->
      acq_valid && acq_data == reacq_copy);

  a_reuse_window :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid && reuse_form |-> window_match);

  a_reuse_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      reacq_valid && reacq_reuse |-> !reacq_job.new_snapshot);

  // Load no host job while a reacquisition waits, and start one only on an idle port
  a_host_after_reacq :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !reacq_valid && !reacq_waiting && acq_ready);

  a_reacq_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      reacq_slot |-> acq_ready && !acq_valid && !reacq_valid && !host_held && !reacq_held);

  // Hold at most one loaded job in the output register, of the kind it came from
  a_held_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_held && reacq_held));

  a_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (host_held || reacq_held));

  a_held_kind :
  assert property (@(posedge clk) disable iff (!rst_n) reacq_held |-> out_job.reacq);

  a_offered_valid :
  assert property (@(posedge clk) disable iff (!rst_n) offered |-> out_valid);

  a_reuse_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_reuse |-> reacq_held);

  c_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n)
      reacq_held && reacq_copy_reuse && acq_valid && acq_data != reacq_copy);

  c_reuse_take :
  cover property (@(posedge clk) disable iff (!rst_n) take && reuse_form);

endmodule
