// Notch types and multiplier schedule

package kg_fe_notch_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  localparam int NOTCH_SECTIONS = REAL_IF_INPUT ? 2 * NOTCH_UNITS : NOTCH_UNITS;
  localparam int NOTCH_SECTION_W = 2;
  localparam int NOTCH_DOTS = REAL_IF_INPUT ? 1 : 2;
  localparam int NOTCH_STEP_W = 5;
  localparam int NOTCH_OPERAND_W = 16;
  localparam int NOTCH_DOT_W = 33;
  localparam int NOTCH_P_W = 18;
  localparam int NOTCH_G_W = 28;
  localparam int NOTCH_POWER_W = 32;
  localparam int NOTCH_D_W = 22;
  localparam int NOTCH_V_W = NOTCH_Z_ACC_W + 1;
  localparam int NOTCH_MAG_W = 17;
  localparam int NOTCH_Q_W = 20;
  localparam int NOTCH_EXPONENT_W = 5;
  localparam int NOTCH_LEAK_SHIFT = 5;
  localparam int NOTCH_A_CHOICES = NOTCH_A_MAX - NOTCH_A_MIN + 1;

  typedef enum logic [2:0] {
    OP_P_I   = 3'd0,
    OP_P_Q   = 3'd1,
    OP_G_I   = 3'd2,
    OP_G_Q   = 3'd3,
    OP_POWER = 3'd4,
    OP_BOUND = 3'd5,
    OP_MAG   = 3'd6
  } notch_op_e;

  localparam int NOTCH_OPS = 7;

  typedef struct packed {
    logic signed [NOTCH_SAMPLE_W-1:0] i;
    logic signed [NOTCH_SAMPLE_W-1:0] q;
  } notch_x_t;

  typedef struct packed {
    logic signed [NOTCH_XF_W-1:0] i;
    logic signed [NOTCH_XF_W-1:0] q;
  } notch_xf_t;

  // Two products and their sum or difference
  typedef struct packed {
    logic signed [NOTCH_OPERAND_W-1:0] a0;
    logic signed [NOTCH_OPERAND_W-1:0] b0;
    logic signed [NOTCH_OPERAND_W-1:0] a1;
    logic signed [NOTCH_OPERAND_W-1:0] b1;
    logic                              subtract;
  } notch_operands_t;

  typedef logic signed [NOTCH_DOT_W-1:0] notch_dot_t;

  // Inexact leak flags of a prediction, one per pole contraction
  typedef logic [NOTCH_A_CHOICES-1:0] notch_inexact_t;

  typedef struct packed {
    logic                       valid;
    logic [NOTCH_SECTION_W-1:0] section;
    notch_op_e                  op;
  } notch_issue_t;

  function automatic notch_issue_t issue(input logic [NOTCH_SECTION_W-1:0] section,
                                         input notch_op_e op);
    return '{valid: 1'b1, section: section, op: op};
  endfunction

  // Index of the highest set bit, zero for none
  function automatic logic [NOTCH_EXPONENT_W-1:0] top_bit(input logic [NOTCH_POWER_W-1:0] value);
    logic [NOTCH_EXPONENT_W-1:0] index;
    index = '0;
    for (int position = 1; position < NOTCH_POWER_W; position++) begin
      if (value[position]) index = NOTCH_EXPONENT_W'(position);
    end
    return index;
  endfunction

  // Flag, for each pole contraction a, a prediction whose low a bits are not all zero
  function automatic notch_inexact_t inexact_of(input logic [NOTCH_A_MAX-1:0] low);
    notch_inexact_t flags;
    for (int choice = 0; choice < NOTCH_A_CHOICES; choice++) begin
      flags[choice] = (low & NOTCH_A_MAX'((1 << (NOTCH_A_MIN + choice)) - 1)) != '0;
    end
    return flags;
  endfunction

  // Leak the estimate towards the new power
  function automatic logic [NOTCH_POWER_W-1:0] leaky_power(input logic [NOTCH_POWER_W-1:0] estimate,
                                                           input logic [NOTCH_POWER_W-1:0] sample);
    return NOTCH_POWER_W
        '($signed({1'b0, estimate}) +
          (($signed({1'b0, sample}) - $signed({1'b0, estimate})) >>> NOTCH_LEAK_SHIFT));
  endfunction

  // Issue slots per step after the sample reaches the first section. A result is
  // ready three steps after its issue. The settings of the next sample are copied at
  // step NOTCH_LATENCY + 1, so the survey's first predictions are issued in that very
  // cycle and land with the next sample, and every bound lands after the predictions.
  function automatic notch_issue_t notch_schedule(input logic [NOTCH_STEP_W-1:0] step,
                                                  input int dot);
    notch_issue_t none;
    none = '{valid: 1'b0, section: '0, op: OP_P_I};
    if (REAL_IF_INPUT) begin
      case (step)
        5'd1: return issue(0, OP_G_I);
        5'd2: return issue(0, OP_G_Q);
        5'd3: return issue(2, OP_G_I);
        5'd4: return issue(2, OP_G_Q);
        5'd5: return issue(0, OP_POWER);
        5'd6: return issue(2, OP_POWER);
        5'd7: return issue(0, OP_MAG);
        5'd8: return issue(0, OP_P_I);
        5'd9: return issue(0, OP_P_Q);
        5'd10: return issue(1, OP_P_I);
        5'd11: return issue(1, OP_P_Q);
        5'd12: return issue(0, OP_BOUND);
        5'd13: return issue(2, OP_MAG);
        5'd14: return issue(2, OP_P_I);
        5'd15: return issue(2, OP_P_Q);
        5'd16: return issue(3, OP_P_I);
        5'd17: return issue(3, OP_P_Q);
        5'd18: return issue(2, OP_BOUND);
        default: return none;
      endcase
    end else begin
      case (step)
        5'd1: return issue(0, dot == 0 ? OP_G_I : OP_G_Q);
        5'd2: return issue(1, dot == 0 ? OP_G_I : OP_G_Q);
        5'd3: return issue(NOTCH_SECTION_W'(dot), OP_POWER);
        5'd4: return issue(NOTCH_SECTION_W'(dot), OP_MAG);
        5'd5: return issue(0, dot == 0 ? OP_P_I : OP_P_Q);
        5'd6: return issue(1, dot == 0 ? OP_P_I : OP_P_Q);
        5'd7: return issue(NOTCH_SECTION_W'(dot), OP_BOUND);
        default: return none;
      endcase
    end
  endfunction

endpackage
