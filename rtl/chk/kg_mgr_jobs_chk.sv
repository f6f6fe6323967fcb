// Search job port checker

module kg_mgr_jobs_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     job_valid,
    input logic     job_ready,
    input acq_job_t job_data,
    input logic     window_kept,
    input logic     out_reuse,
    input logic     out_free,
    input logic     rebuild
);

  // Offer a reuse job only on the window it was predicted for
  a_reuse_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_data.reacq && !job_data.new_snapshot |-> out_reuse && window_kept);

  // A rebuilt job searches every block of a new capture
  a_rebuild_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild && !out_free |=> job_data.new_snapshot && job_data.first_block == '0 &&
      int'(job_data.last_block) == ACQ_BLOCKS - 1);

  c_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild);

  c_reuse_take :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready && out_reuse);

endmodule
