// Notch cascade checker

module kg_fe_notch_chk
  import kg_build_pkg::*;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic         [NOTCH_SECTIONS-1:0] section_in_valid,
    input logic         [NOTCH_SECTIONS-1:0] section_in_held,
    input logic         [NOTCH_SECTIONS-1:0] section_notching,
    input logic         [NOTCH_SECTIONS-1:0] section_out_valid,
    input notch_x_t     [NOTCH_SECTIONS-1:0] section_out_x,
    input notch_z_t     [NOTCH_SECTIONS-1:0] section_z,
    input logic         [NOTCH_SECTIONS-1:0] y_clipped,
    // Only lead sections reject an update
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [NOTCH_SECTIONS-1:0] bound_reject,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [   NOTCH_UNITS-1:0] engaged,
    input notch_cfg_t                        settings,
    input logic                              out_valid,
    input cplx_sample_t                      out_sample,
    input logic         [   NOTCH_UNITS-1:0] out_notching,
    input cplx_sample_t                      in_sample,
    input logic                              requant_clipped
);

  localparam int PAIR = NOTCH_SECTIONS / NOTCH_UNITS;
  localparam longint Z_BOUND = longint'(1) << (2 * NOTCH_Z_FRAC);

  function automatic longint square_sum(input notch_z_t value);
    return longint'(value.i) * longint'(value.i) + longint'(value.q) * longint'(value.q);
  endfunction

  for (genvar section = 0; section < NOTCH_SECTIONS; section++) begin : g_section
    // Keep every zero operand on or inside the unit circle
    a_zero_bound :
    assert property (@(posedge clk) disable iff (!rst_n) square_sum(section_z[section]) <= Z_BOUND);

    // Give exactly zero for a held sample while notching
    a_held_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        section_in_valid[section] && section_in_held[section] && section_notching[section] |=>
        section_out_x[section] == '0);

    // Leave this cover out of a build with 2-bit input, because y never reaches its limit there
    if (!REAL_IF_INPUT) begin : g_y_limit
      c_y_saturated :
      cover property (@(posedge clk) disable iff (!rst_n)
          section_out_valid[section] && y_clipped[section] && section_notching[section]);
    end

    if (section % PAIR == 0) begin : g_lead
      c_bound_reject :
      cover property (@(posedge clk) disable iff (!rst_n) bound_reject[section]);
    end
  end

  // Pass the blanker's sample while no unit notches
  a_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_notching == '0 |-> out_sample == in_sample);

  c_requant_clip :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && requant_clipped);

  for (genvar unit = 0; unit < NOTCH_UNITS; unit++) begin : g_unit
    logic settings_moved;

    // Note a settings change since the unit took its sample
    always_ff @(posedge clk) begin
      if (!rst_n) settings_moved <= 1'b0;
      else if (section_in_valid[unit*PAIR]) settings_moved <= 1'b0;
      else if (settings != $past(settings)) settings_moved <= 1'b1;
    end

    c_off :
    cover property (@(posedge clk) disable iff (!rst_n)
        section_in_valid[unit*PAIR] && settings.unit[unit].mode == NOTCH_OFF);

    c_auto :
    cover property (@(posedge clk) disable iff (!rst_n)
        section_in_valid[unit*PAIR] && settings.unit[unit].mode == NOTCH_AUTO);

    c_forced :
    cover property (@(posedge clk) disable iff (!rst_n)
        section_in_valid[unit*PAIR] && settings.unit[unit].mode == NOTCH_FORCED);

    c_fixed :
    cover property (@(posedge clk) disable iff (!rst_n)
        section_in_valid[unit*PAIR] && settings.unit[unit].mode == NOTCH_FIXED);

    c_engage :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(engaged[unit]));

    c_disengage :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(
        engaged[unit]
    ) && settings.unit[unit].mode == NOTCH_AUTO);

    c_settings_meet_engage :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(engaged[unit]) && settings_moved);
  end

endmodule
