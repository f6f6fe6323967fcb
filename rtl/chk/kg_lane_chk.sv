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
    input sample_n_t   capture_sample,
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

  localparam int COUNT_W = $clog2(NUM_CHANNELS + 1);

  logic                    event_take;
  logic      [COUNT_W-1:0] same_sample_count;
  sample_n_t               last_event_sample;
  sample_n_t               captured_sample;
  logic                    captured_valid;

  assign event_take = events_valid && events_ready;

  // Count the dumps taken in a row for one sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      same_sample_count <= '0;
    end else if (event_take) begin
      same_sample_count <= (same_sample_count != '0 && events_data.sample == last_event_sample) ?
          same_sample_count + 1'b1 : COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (event_take) last_event_sample <= events_data.sample;
  end

  // Keep the sample of the last measurement
  always_ff @(posedge clk) begin
    if (!rst_n) captured_valid <= 1'b0;
    else if (capture_done) captured_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (capture_done) captured_sample <= capture_sample;
  end

  c_every_channel_one_sample :
  cover property (@(posedge clk) disable iff (!rst_n) same_sample_count == COUNT_W'(NUM_CHANNELS));

  // Dump at a code epoch on the measurement sample
  c_epoch_on_measurement :
  cover property (@(posedge clk) disable iff (!rst_n) event_take && events_data.epoch &&
      ((capture_arm && events_data.sample == capture_sample) ||
      (captured_valid && events_data.sample == captured_sample)));

endmodule
