// Channel manager command pipeline checker

module kg_mgr_cmd_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int MAX_IN_FLIGHT = 4,
    localparam int LEVEL_W = $clog2(MAX_IN_FLIGHT + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    lane_valid,
    input logic                    lane_ready,
    input gen_t                    lane_gen,
    input sample_n_t               lane_apply_sample,
    input lane_cmd_t               lane_payload,
    input logic                    loop_valid,
    input logic                    loop_ready,
    input loop_cmd_t               loop_data,
    input logic      [LEVEL_W-1:0] pipe_count,
    input logic                    s1_valid,
    input logic                    side_push_ready,
    input logic                    side_pop_valid,
    input logic                    handoff_out_valid,
    input logic                    lane_push,
    input logic                    lane_push_ready,
    input logic                    loop_push,
    input logic                    loop_push_ready,
    input sample_n_t               sample_n,
    input logic                    booking_load,
    input logic                    booking_busy
);

  // Least lead of a START over the sample in which the lane takes it
  localparam int LOAD_WAIT = 144;
  localparam int MIN_START_LEAD = (LOAD_WAIT + 2 * CYCLES_PER_SAMPLE - 1) / CYCLES_PER_SAMPLE;

  // Hold outputs until taken
  a_lane_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && lane_valid && !lane_ready |=> lane_valid && $stable(
      lane_gen
  ) && $stable(
      lane_apply_sample
  ) && $stable(
      lane_payload
  ));

  a_loop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && loop_valid && !loop_ready |=> loop_valid && $stable(
      loop_data
  ));

  // Measure the lead by the 48-bit difference, so the order holds across the wrap
  sample_n_t lead;
  sample_n_t start_margin;

  assign lead = lane_apply_sample - sample_n;
  assign start_margin = lead - SAMPLE_N_W'(MIN_START_LEAD);

  // No start is ever late, and no other command is taken after its apply sample
  a_start_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_ready && lane_payload.op == CMD_START |->
      !lead[SAMPLE_N_W-1] && !start_margin[SAMPLE_N_W-1]);

  a_cmd_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid && lane_ready |-> lead != '0 && !lead[SAMPLE_N_W-1]);

  // Credits keep every queue from filling
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pipe_count) <= MAX_IN_FLIGHT);

  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> side_push_ready);

  a_side_order :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_out_valid |-> side_pop_valid);

  a_lane_room :
  assert property (@(posedge clk) disable iff (!rst_n) lane_push |-> lane_push_ready);

  a_loop_room :
  assert property (@(posedge clk) disable iff (!rst_n) loop_push |-> loop_push_ready);

  // Load the bookings with no command in stages 0 and 1
  a_booking_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) booking_load |-> !booking_busy);

  // Every start carries sub-dumps
  a_start_sub_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_payload.op == CMD_START |-> lane_payload.sub_dump);

  c_credit_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(pipe_count) == MAX_IN_FLIGHT);

endmodule
