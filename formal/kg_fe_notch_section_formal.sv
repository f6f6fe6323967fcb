// Notch section zero bound proof harness

module kg_fe_notch_section_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
#(
    parameter bit HALF_PLANE = 1'b0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            in_held,
    input logic                            in_round_up,
    input notch_x_t                        in_x,
    input notch_mode_e                     mode,
    input notch_mode_e                     next_mode,
    input notch_z_t                        next_fixed_z,
    input logic        [    NOTCH_A_W-1:0] a,
    input logic        [NOTCH_SHIFT_W-1:0] step_shift,
    input notch_z_t                        fixed_request,
    input logic                            notching,
    input logic                            adapt_enable,
    input logic                            z_take,
    input logic        [    NOTCH_OPS-1:0] result_valid,
    input notch_dot_t  [    NOTCH_OPS-1:0] result_free
);

  localparam notch_dot_t Z_BOUND = notch_dot_t'(1) <<< (2 * NOTCH_Z_FRAC);
  localparam longint HALF_Z = longint'(1) << (NOTCH_Z_FRAC - 1);
  localparam logic [NOTCH_OPERAND_W-1:0] REST_Z = HALF_PLANE ? NOTCH_OPERAND_W'(HALF_Z) : '0;
  localparam longint HALF_Z0 = longint'(1) << (NOTCH_Z_ACC_FRAC - 1);
  localparam int PULL_SHIFT = 12;

  logic                                    started = 1'b0;
  logic                                    fixed_ok;
  notch_z_t                                fixed_z;
  notch_dot_t      [        NOTCH_OPS-1:0] result;
  notch_inexact_t  [        NOTCH_OPS-1:0] result_inexact;
  notch_operands_t [        NOTCH_OPS-1:0] operands;
  notch_z_t                                z;
  logic                                    fixed_sample;
  logic signed     [    NOTCH_Z_ACC_W-1:0] pulled_i;
  logic signed     [    NOTCH_Z_ACC_W-1:0] pulled_q;

  // Stand a free table in for the squares. The section only compares sums of table
  // entries, so a proof for every table holds for the true squares, and the solver
  // never has to compare two multipliers.
  logic signed     [2*NOTCH_OPERAND_W-1:0] square_table   [1<<NOTCH_OPERAND_W];

  function automatic notch_dot_t square_sum(input logic [NOTCH_OPERAND_W-1:0] value_i,
                                            input logic [NOTCH_OPERAND_W-1:0] value_q);
    return NOTCH_DOT_W'(square_table[value_i]) + NOTCH_DOT_W'(square_table[value_q]);
  endfunction

  kg_fe_notch_section #(
      .ADAPT     (1'b1),
      .HALF_PLANE(HALF_PLANE)
  ) u_section (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_held       (in_held),
      .in_round_up   (in_round_up),
      .in_x          (in_x),
      .mode          (mode),
      .next_mode     (next_mode),
      .next_fixed_z  (next_fixed_z),
      .a             (a),
      .step_shift    (step_shift),
      .fixed_z       (fixed_z),
      .fixed_ok      (fixed_ok),
      .notching      (notching),
      .adapt_enable  (adapt_enable),
      .lead_z        ('0),
      .lead_z_next   ('0),
      .z_take        (z_take),
      .result_valid  (result_valid),
      .result        (result),
      .result_inexact(result_inexact),
      .operands      (operands),
      .out_valid     (),
      .out_held      (),
      .out_x         (),
      .z             (z),
      .z_next        (),
      .xf_clipped    (),
      .y_clipped     (),
      .bound_reject  ()
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (a >= NOTCH_A_W'(NOTCH_A_MIN) && a <= NOTCH_A_W'(NOTCH_A_MAX));
    assume (square_sum('0, '0) <= Z_BOUND);
    assume (square_sum(REST_Z, '0) <= Z_BOUND);
  end

  // Order the squares of a zero pulled in and of the zero it came from as the true squares
  // are, since neither rail grows in magnitude
  assign pulled_i = u_section.z0_i - (u_section.z0_i >>> PULL_SHIFT);
  assign pulled_q = u_section.z0_q - (u_section.z0_q >>> PULL_SHIFT);

  always_comb begin
    assume (square_table[pulled_i[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]] <=
            square_table[u_section.z0_i[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]]);
    assume (square_table[pulled_q[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]] <=
            square_table[u_section.z0_q[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]]);
  end

  // Check the host's zero as the cascade does
  assign fixed_ok = square_sum(fixed_request.i, fixed_request.q) <= Z_BOUND;
  assign fixed_z  = fixed_ok ? fixed_request : '0;

  // Answer the bound from its operands, every other product free
  always_comb begin
    result = result_free;
    result[OP_BOUND] = square_sum(operands[OP_BOUND].a0, operands[OP_BOUND].a1);
    for (int op = 0; op < NOTCH_OPS; op++)
    result_inexact[op] = inexact_of(result[op][NOTCH_Z_FRAC+:NOTCH_A_MAX]);
  end

  // Note whether the zero operand belongs to a fixed sample
  always_ff @(posedge clk) begin
    if (!rst_n) fixed_sample <= 1'b0;
    else if (in_valid) fixed_sample <= mode == NOTCH_FIXED;
  end

  // Keep the inexact flags of each held prediction true to its low bits
  always_comb begin
    if (started) begin
      a_inexact_i : assert (u_section.inexact_i == inexact_of(u_section.p_i[NOTCH_A_MAX-1:0]));
      a_inexact_q : assert (u_section.inexact_q == inexact_of(u_section.p_q[NOTCH_A_MAX-1:0]));
    end
  end

  // Keep the zero and every zero operand in the adaptation region
  always_comb begin
    if (started) begin
      a_z0_disk :
      assert (square_sum(
          u_section.z0_i[NOTCH_Z_ACC_W-1-:NOTCH_Z_W], u_section.z0_q[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]
      ) <= Z_BOUND);
      a_adapt_disk : assert (square_sum(u_section.z_adapt.i, u_section.z_adapt.q) <= Z_BOUND);
      a_z_disk : assert (square_sum(z.i, z.q) <= Z_BOUND);
      if (HALF_PLANE) begin
        a_z0_half : assert (longint'(u_section.z0_i) >= HALF_Z0);
        a_adapt_half : assert (longint'(u_section.z_adapt.i) >= HALF_Z);
        if (!fixed_sample) begin
          a_z_half : assert (longint'(z.i) >= HALF_Z);
        end
      end
    end
  end

endmodule
