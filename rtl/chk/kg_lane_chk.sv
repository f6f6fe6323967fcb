// Lane array checker

module kg_lane_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        events_valid,
    input logic        events_ready,
    input dump_event_t events_data,
    input logic        dump_req,
    input logic        dump_rvalid,
    input logic        capture_req,
    input logic        capture_rvalid,
    input logic        capture_done,
    input logic        capture_arm,
    input logic        cmd_ready,
    input logic        loop_ready
);

  // Hold an offered dump event until it is taken
  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && events_valid && !events_ready |=> events_valid && $stable(
      events_data
  ));

  // Answer every read two cycles on
  a_dump_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dump_req |-> ##2 dump_rvalid);

  a_dump_answer :
  assert property (@(posedge clk) disable iff (!rst_n) dump_rvalid |-> $past(dump_req, 2));

  a_capture_latency :
  assert property (@(posedge clk) disable iff (!rst_n) capture_req |-> ##2 capture_rvalid);

  a_capture_answer :
  assert property (@(posedge clk) disable iff (!rst_n) capture_rvalid |-> $past(capture_req, 2));

  // Signal a capture only while armed
  a_done_armed :
  assert property (@(posedge clk) disable iff (!rst_n) capture_done |-> capture_arm);

  // Take no update in reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !loop_ready);

endmodule
