// Lane NCO checker

module kg_lane_nco_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  cmd_valid,
    input logic  cmd_ready,
    input logic  cmd_full,
    input logic  loop_valid,
    input logic  loop_ready,
    input logic  loop_full,
    input logic  load_valid,
    input logic  load_ready,
    input logic  start_offered,
    input logic  seq_valid,
    input slot_t seq_slot,
    input logic  out_last,
    input logic  g_active,
    input logic  cmd_applied,
    input logic  cmd_start,
    input logic  cmd_stop,
    input logic  cmd_move,
    input logic  cmd_late,
    input logic  loop_taken,
    input logic  loop_late,
    input logic  loop_stale
);

  // Accept only into an empty pending register
  a_cmd_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> !cmd_full);

  a_loop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) loop_valid && loop_ready |-> !loop_full);

  // Load the code fetch exactly with each accepted START
  a_load_start :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> start_offered && cmd_valid);

  a_start_load :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready && start_offered |-> load_valid && load_ready);

  // Visit the eight slots in order
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && seq_valid && seq_slot != SLOT_W'(CHANNELS_PER_LANE - 1) |=> seq_valid && seq_slot == $past(
      seq_slot
  ) + 1'b1);

  // Dump only active channels
  a_dump_active :
  assert property (@(posedge clk) disable iff (!rst_n) out_last |-> g_active);

  // Apply every update kind on time and late
  c_start_on_time :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && cmd_start && !cmd_late);

  c_start_late :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && cmd_start && cmd_late);

  c_stop_on_time :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && cmd_stop && !cmd_late);

  c_stop_late :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && cmd_stop && cmd_late);

  c_move_on_time :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && cmd_move && !cmd_late);

  c_move_late :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && cmd_move && cmd_late);

  c_loop_on_time :
  cover property (@(posedge clk) disable iff (!rst_n) loop_taken && !loop_late);

  c_loop_late :
  cover property (@(posedge clk) disable iff (!rst_n) loop_taken && loop_late);

  // Apply a command and a loop update on one sample
  c_command_and_loop :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_applied && loop_taken);

  c_stale_generation :
  cover property (@(posedge clk) disable iff (!rst_n) loop_stale);

endmodule
