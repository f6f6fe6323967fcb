// 1PPS and time-mark checker

module kg_mgr_timing_chk (
    input logic clk,
    input logic rst_n,
    input logic pps_enable,
    input logic pps_out,
    input logic time_mark_event
);

  // Output low while disabled
  a_pps_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !pps_enable |=> !pps_out);

  // Output low in reset
  a_pps_reset :
  assert property (@(posedge clk) !rst_n |=> !pps_out && !time_mark_event);

  c_mark :
  cover property (@(posedge clk) disable iff (!rst_n) time_mark_event);

endmodule
