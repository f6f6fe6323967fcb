// Search array checker

module kg_acq_array_chk
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pass_valid,
    input logic                         pass_ready,
    input acq_pass_t                    pass_data,
    input logic                         done_valid,
    input logic                         done_ready,
    input acq_pass_t                    done_data,
    input logic      [PSUM_BUFFERS-1:0] buf_free,
    input logic      [PSUM_BUFFERS-1:0] claimed,
    input logic                         accept,
    input logic                         choice,
    input logic                         running,
    input logic                         stepping,
    input logic                         stepping_allowed,
    input logic                         snap_valid,
    input logic                         close_valid,
    input logic                         root_drain,
    input logic                         psum_valid,
    input logic                         psum_buffer,
    input logic      [    ACQ_MS_W-1:0] psum_ms,
    input logic      [       HYP_W-1:0] psum_hyp,
    input logic                         pass_written,
    input logic                         done_push_ready
);

  localparam logic [HYP_W-1:0] LAST_HYP = HYP_W'(NUM_HYPOTHESES - 1);

  // Refuse passes in reset
  a_passes_reset :
  assert property (@(posedge clk) !rst_n |-> !pass_ready);

  // Hold streams until taken
  a_pass_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pass_valid && !pass_ready |=> pass_valid && $stable(
      pass_data
  ));

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid && !done_ready |=> done_valid && $stable(
      done_data
  ));

  // Start a pass only in a free buffer of our own
  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> buf_free[choice] && !claimed[choice]);

  a_block_range :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> int'(pass_data.block) < ACQ_BLOCKS);

  // Write partials only to a claimed buffer, in hypothesis order
  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) psum_valid |-> claimed[psum_buffer]);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psum_valid && psum_hyp != LAST_HYP |=>
      psum_valid && psum_hyp == $past(
      psum_hyp
  ) + 1'b1 && psum_ms == $past(
      psum_ms
  ));

  // Samples arrive only while a pass runs, and steps only after the fill
  a_samples_running :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> running);

  a_steps_filled :
  assert property (@(posedge clk) disable iff (!rst_n) stepping |-> stepping_allowed);

  // Shadow load and drain never meet
  a_close_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !(close_valid && root_drain));

  // The done queue always has room
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass_written |-> done_push_ready);

endmodule
