// Peak tracker checker

module kg_acq_tracker_chk
  import kg_pkg::*;
  import kg_acq_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic     [ACQ_NUM_PEAKS-1:0]                   entry_valid,
    input logic     [ACQ_NUM_PEAKS-1:0][ ACQ_POWER_W-1:0] entry_power,
    input logic     [ACQ_NUM_PEAKS-1:0][CODE_PHASE_W-1:0] entry_phase,
    input doppler_t [ACQ_NUM_PEAKS-1:0]                   entry_doppler
);

  localparam int DOPPLER_MIN = -ACQ_FINE_BINS * (2 ** (COARSE_W - 1)) - ACQ_FINE_BINS / 2;
  localparam int DOPPLER_MAX = ACQ_FINE_BINS * (2 ** (COARSE_W - 1)) - 1 - ACQ_FINE_BINS / 2;

  for (genvar slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin : g_slot
    // Entries never hold a surplus cell
    a_phase_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[slot] |-> int'(entry_phase[slot]) < CODE_PHASES);

    // Dopplers stay within the tiles, as the tracker's short comparisons need
    a_doppler_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[slot] |-> int'(entry_doppler[slot]) >= DOPPLER_MIN && int'(entry_doppler[slot]) <= DOPPLER_MAX);

    // Filled entries come first, strongest first
    if (slot > 0) begin : g_order
      a_filled_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[slot] |-> entry_valid[slot-1]);

      a_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[slot] |-> entry_power[slot-1] >= entry_power[slot]);
    end
  end

endmodule
