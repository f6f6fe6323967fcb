// Search job queue hand-over checker

module kg_mgr_jobs_queue_chk
  import kg_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic     clk,
    input logic     rst_n,
    input logic     host_push,
    input acq_job_t host_data,
    input logic     queue_pop,
    input logic     out_free,
    input logic     acq_valid,
    input logic     acq_ready,
    input acq_job_t acq_data,
    input logic     reacq_valid,
    input logic     reacq_ready,
    input acq_job_t reacq_job,
    input logic     reacq_waiting,
    input logic     reacq_slot
);

  localparam int COPIES = 16;
  localparam int INDEX_W = $clog2(COPIES);

  acq_job_t copy[COPIES];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic out_host;
  logic take;

  assign take = acq_valid && acq_ready;

  // Keep a copy of every host job taken into the queue, and note where the offered job came from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      out_host    <= 1'b0;
    end else begin
      if (host_push) begin
        copy[write_index] <= host_data;
        write_index <= write_index + 1'b1;
      end
      if (take && out_host) read_index <= read_index + 1'b1;
      if (out_free) out_host <= queue_pop && !reacq_valid;
    end
  end

  // Hold the offered job until the engine takes it
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      acq_data
  ));

  // Offer every host job once, in order and unchanged, and never more than were pushed
  a_host_order :
  assert property (@(posedge clk) disable iff (!rst_n) take && out_host |-> acq_data == copy[read_index]);

  a_host_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      INDEX_W'(write_index - read_index) <= INDEX_W'(DEPTH + 1));

  // Offer a taken reacquisition job next, and load no host job while one waits
  a_reacq_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && reacq_valid && reacq_ready |=> acq_valid && !out_host && acq_data == $past(
      reacq_job
  ));

  a_host_after_reacq :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !reacq_valid && !reacq_waiting && acq_ready);

  a_reacq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) reacq_slot |-> acq_ready && !acq_valid && !reacq_valid);

endmodule
