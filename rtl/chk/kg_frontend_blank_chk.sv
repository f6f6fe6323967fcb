// Blanking settings checker

module kg_frontend_blank_chk
  import kg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                slot_started,
    input logic                blank_started,
    input logic                blank_enable,
    input logic [SAMPLE_W-1:0] blank_threshold,
    input logic                sample_valid,
    input logic [        31:0] blank_count
);

  // Settings move only at a slot start once slots run
  a_settings_at_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && blank_started && !slot_started |=> $stable(
      blank_enable
  ) && $stable(
      blank_threshold
  ));

  // At most one count per sample, landing with the sample
  a_count_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) blank_count != $past(
      blank_count
  ) |-> sample_valid);

  a_count_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> blank_count - $past(
      blank_count
  ) <= 32'd1);

  c_blank_changed :
  cover property (@(posedge clk) disable iff (!rst_n) slot_started ##1 $changed(blank_threshold));

endmodule
