// Notch engage checker

module kg_fe_notch_engage_chk
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                magnitude_valid,
    input logic        [      NOTCH_MAG_W-1:0] magnitude,
    input notch_mode_e                         mode,
    input logic        [NOTCH_THRESHOLD_W-1:0] on_threshold,
    input logic        [NOTCH_THRESHOLD_W-1:0] off_threshold,
    input logic        [     NOTCH_HOLD_W-1:0] hold,
    input logic                                engaged
);

  int   run_seen;
  int   run_needed;
  logic meets;
  logic completes;

  assign meets      = engaged ? magnitude < NOTCH_MAG_W'(off_threshold) : magnitude > NOTCH_MAG_W'(on_threshold);
  assign run_needed = hold == '0 ? 1 : int'(hold);
  assign completes = mode == NOTCH_AUTO && meets && run_seen + 1 >= run_needed;

  // Count the samples of the current run
  always_ff @(posedge clk) begin
    if (!rst_n) run_seen <= 0;
    else if (magnitude_valid)
      run_seen <= (mode == NOTCH_AUTO && meets && !completes) ? run_seen + 1 : 0;
  end

  // Change state only at the end of a full run, or on leaving auto
  a_change_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      magnitude_valid && mode == NOTCH_AUTO |=> engaged == ($past(
      engaged
  ) ^ $past(
      completes
  )));

  a_leave_auto :
  assert property (@(posedge clk) disable iff (!rst_n) magnitude_valid && mode != NOTCH_AUTO |=> !engaged);

  // Skip the edge that releases a reset
  // Its attempt is no longer disabled when it sees the reset clear engaged one edge later.
  a_change_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !magnitude_valid |=> $stable(engaged));

endmodule
