// Measurement latch checker

module kg_meas_latch_chk #(
    parameter int OUT_DEPTH  = 4,
    parameter int LEVEL_W    = 3,
    parameter int ARM_WINDOW = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    arm,
    input logic                                    done,
    input logic           [kg_pkg::SAMPLE_N_W-1:0] epoch_sample,
    input logic           [kg_pkg::SAMPLE_N_W-1:0] now_sample,
    input logic                                    req,
    input logic                                    out_push,
    input logic                                    out_push_ready,
    input logic           [           LEVEL_W-1:0] outstanding,
    input logic                                    records_valid,
    input logic                                    records_ready,
    input kg_pkg::entry_t                          records_data
);

  // Hold the arm until done
  a_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && arm && !done |=> !rst_n || (arm && $stable(
      epoch_sample
  )));

  // Arm no further than the window ahead, modulo the sample count
  logic [kg_pkg::SAMPLE_N_W-1:0] window_margin;
  assign window_margin = now_sample + kg_pkg::SAMPLE_N_W'(ARM_WINDOW) - epoch_sample;

  a_arm_window :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> !window_margin[kg_pkg::SAMPLE_N_W-1]);

  // Read only after the copy
  a_read_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !arm);

  // Never lose an answer
  a_push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= LEVEL_W'(OUT_DEPTH));

  // Hold a record until taken
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && records_valid && !records_ready |=> records_valid && $stable(
      records_data
  ));

endmodule
