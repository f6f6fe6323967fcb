// Dump slot and dump queue checker

module kg_lane_store_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  write_dump,
    input slot_t write_slot,
    input logic  unread,
    input logic  read_req,
    input slot_t read_slot
);

  // Never overwrite a dump the reader has not taken
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) write_dump && unread |-> read_req && read_slot == write_slot);

endmodule
