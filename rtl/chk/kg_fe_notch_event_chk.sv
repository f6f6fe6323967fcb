// Notch event path checker

module kg_fe_notch_event_chk
  import kg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         ready,
    input notch_event_t event_data
);

  // Hold an offered event until it is taken
  a_hold_event :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
      event_data
  ));

endmodule
