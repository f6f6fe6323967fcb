// Notch section zero checker

module kg_fe_notch_section_chk
  import kg_pkg::*;
  import kg_fe_notch_pkg::*;
#(
    parameter bit HALF_PLANE = 1'b0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic signed [NOTCH_Z_ACC_W-1:0] z0_i,
    input logic signed [NOTCH_Z_ACC_W-1:0] z0_q,
    input notch_z_t                        z_adapt,
    input logic                            bound_reject
);

  localparam longint Z_BOUND = longint'(1) << (2 * NOTCH_Z_FRAC);
  localparam longint HALF_Z0 = longint'(1) << (NOTCH_Z_ACC_FRAC - 1);
  localparam longint HALF_Z = longint'(1) << (NOTCH_Z_FRAC - 1);
  localparam int Z_SHIFT = NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC;
  localparam int PULL_SHIFT = 12;

  logic signed [NOTCH_Z_ACC_W-1:0] last_i;
  logic signed [NOTCH_Z_ACC_W-1:0] last_q;
  logic                            keep;
  longint                          expected_i;
  longint                          expected_q;

  function automatic longint square_sum(input longint value_i, input longint value_q);
    return value_i * value_i + value_q * value_q;
  endfunction

  function automatic longint pulled(input longint value);
    return value - (value >>> PULL_SHIFT);
  endfunction

  // Keep the zero inside the unit circle
  a_z0_disk :
  assert property (@(posedge clk) disable iff (!rst_n) square_sum(
      longint'(z0_i) >>> Z_SHIFT, longint'(z0_q) >>> Z_SHIFT
  ) <= Z_BOUND);

  a_adapt_disk :
  assert property (@(posedge clk) disable iff (!rst_n) square_sum(
      longint'(z_adapt.i), longint'(z_adapt.q)
  ) <= Z_BOUND);

  // Pull the zero in after a refused update, unless a lite leader's would leave the half-plane
  always_ff @(posedge clk) begin
    last_i <= z0_i;
    last_q <= z0_q;
  end

  assign keep = HALF_PLANE && pulled(longint'(last_i)) < HALF_Z0;
  assign expected_i = keep ? longint'(last_i) : pulled(longint'(last_i));
  assign expected_q = keep ? longint'(last_q) : pulled(longint'(last_q));

  a_reject_pull :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_reject |-> longint'(z0_i) == expected_i && longint'(z0_q) == expected_q);

  // Keep a lite leader's zero at a real part of 0.5 or more
  if (HALF_PLANE) begin : g_half_plane
    a_z0_half :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(z0_i) >= HALF_Z0);

    a_adapt_half :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(z_adapt.i) >= HALF_Z);
  end

endmodule
