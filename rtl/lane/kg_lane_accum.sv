// Tap accumulators and dump slots

module kg_lane_accum
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int PRODUCT_W = 15
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  lane_t                       lane,
    input  logic                        in_valid,
    input  slot_t                       next_slot,
    input  slot_t                       in_slot,
    input  logic                        in_active,
    input  logic                        in_add,
    input  logic                        in_restart,
    input  logic                        in_last,
    input  logic signed [PRODUCT_W-1:0] in_i       [NUM_TAPS],
    input  logic signed [PRODUCT_W-1:0] in_q       [NUM_TAPS],
    input  dump_event_t                 in_event,
    output logic                        event_valid,
    output dump_event_t                 event_data,
    output logic                        sample_done,
    input  logic                        read_req,
    input  slot_t                       read_slot,
    output dump_taps_t                  read_taps
);

  dump_taps_t acc_q      [CHANNELS_PER_LANE];
  dump_taps_t dump_q     [CHANNELS_PER_LANE];
  // Unread flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       unread_q   [CHANNELS_PER_LANE];
  /* verilator lint_on UNUSEDSIGNAL */
  dump_taps_t acc_read;
  (* keep *)dump_taps_t acc_plus;
  dump_taps_t sum;
  dump_taps_t acc_next;
  logic       write_acc;
  logic       write_dump;

  // Add the products, then choose by the restart and add flags
  // The flags fan out to every tap bit, so they only pick among finished sums. The full sum is kept as a
  // wire, or synthesis steers the adder operands with them and the fan-out lands in front of the carry chain.
  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      acc_plus[t].i = acc_read[t].i + TAP_W'(in_i[t]);
      acc_plus[t].q = acc_read[t].q + TAP_W'(in_q[t]);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      if (in_add) begin
        sum[t].i = in_restart ? TAP_W'(in_i[t]) : acc_plus[t].i;
        sum[t].q = in_restart ? TAP_W'(in_q[t]) : acc_plus[t].q;
      end else begin
        sum[t].i = in_restart ? '0 : acc_read[t].i;
        sum[t].q = in_restart ? '0 : acc_read[t].q;
      end
    end
  end

  assign write_acc  = in_valid && in_active;
  assign write_dump = write_acc && in_last;
  assign acc_next   = in_last ? '0 : sum;

  always_ff @(posedge clk) begin
    if (write_acc) acc_q[in_slot] <= acc_next;
    if (write_dump) dump_q[in_slot] <= sum;
  end

  // Read the next slot a cycle early, so the wide read and the add take one cycle each. A write
  // to that slot in the same cycle is forwarded.
  always_ff @(posedge clk) begin
    if (write_acc && in_slot == next_slot) acc_read <= acc_next;
    else acc_read <= acc_q[next_slot];
  end

  // Track unread dump slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CHANNELS_PER_LANE; k++) unread_q[k] <= 1'b0;
    end else begin
      if (read_req) unread_q[read_slot] <= 1'b0;
      if (write_dump) unread_q[in_slot] <= 1'b1;
    end
  end

  // Push the dump event
  always_comb begin
    event_valid     = write_dump;
    event_data      = in_event;
    event_data.lane = lane;
  end

  assign sample_done = in_valid && (in_slot == SLOT_W'(CHANNELS_PER_LANE - 1));

  // Read a dump slot
  always_ff @(posedge clk) begin
    if (read_req) read_taps <= dump_q[read_slot];
  end

endmodule
