// 1PPS and time-mark checker

module kg_mgr_timing_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pps_enable,
    input logic        pps_polarity,
    input logic [15:0] pps_width,
    input logic        pps_out,
    input logic        pps_event,
    input logic        time_mark_event,
    input logic        time_mark_pending,
    input logic        time_mark_overrun
);

  logic active;
  logic active_last;
  logic run_clean;
  logic polarity_last;
  logic [15:0] run_length;
  logic [15:0] run_width;

  assign active = pps_out ^ pps_polarity;

  // Measure each pulse against the width taken at its edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_last <= 1'b0;
      polarity_last <= 1'b0;
      run_clean <= 1'b0;
      run_length <= '0;
      run_width <= '0;
    end else begin
      active_last   <= active;
      polarity_last <= pps_polarity;
      if (pps_event) begin
        run_clean  <= 1'b1;
        run_length <= 16'd1;
        run_width  <= pps_width;
      end else if (active) begin
        run_length <= run_length + 1'b1;
      end
      if (!pps_enable || pps_polarity != polarity_last) run_clean <= 1'b0;
    end
  end

  // Idle level while disabled, low in reset
  a_pps_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !pps_enable |=> pps_out == $past(
      pps_polarity
  ));

  a_pps_reset :
  assert property (@(posedge clk) !rst_n |=> !pps_out && !pps_event && !time_mark_event);

  // Every pulse lasts exactly its width, and no edge comes while a pulse is high
  a_pps_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_last && !active && run_clean && pps_enable |-> run_length == run_width);

  a_pps_no_edge_in_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pps_event && run_width != '0 |-> !active_last);

  a_pps_event_single :
  assert property (@(posedge clk) disable iff (!rst_n) pps_event |=> !pps_event);

  // Mark events are single cycles, and an overrun is only held with a pending mark
  a_mark_single :
  assert property (@(posedge clk) disable iff (!rst_n) time_mark_event |=> !time_mark_event);

  a_overrun_pending :
  assert property (@(posedge clk) disable iff (!rst_n) time_mark_overrun |-> time_mark_pending);

  c_mark :
  cover property (@(posedge clk) disable iff (!rst_n) time_mark_event);

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) time_mark_overrun);

  c_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) pps_event && pps_width != '0);

endmodule
