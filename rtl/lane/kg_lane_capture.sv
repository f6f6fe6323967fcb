// Measurement capture store

module kg_lane_capture
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input  logic     clk,
    input  logic     write_enable,
    input  slot_t    write_slot,
    input  capture_t write_data,
    input  logic     read_req,
    input  slot_t    read_slot,
    output capture_t read_data
);

  capture_t store_q[CHANNELS_PER_LANE];

  always_ff @(posedge clk) begin
    if (write_enable) store_q[write_slot] <= write_data;
  end

  always_ff @(posedge clk) begin
    if (read_req) read_data <= store_q[read_slot];
  end

endmodule
