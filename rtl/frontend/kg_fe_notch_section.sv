// Adaptive notch section

module kg_fe_notch_section
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
#(
    parameter bit ADAPT      = 1'b1,
    parameter bit HALF_PLANE = 1'b0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic                                in_held,
    input  logic                                in_round_up,
    input  notch_x_t                            in_x,
    input  notch_mode_e                         mode,
    // An image section takes its zero from the lead
    /* verilator lint_off UNUSEDSIGNAL */
    input  notch_mode_e                         next_mode,
    input  notch_z_t                            next_fixed_z,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [    NOTCH_A_W-1:0] a,
    input  logic            [NOTCH_SHIFT_W-1:0] step_shift,
    input  notch_z_t                            fixed_z,
    input  logic                                fixed_ok,
    input  logic                                notching,
    input  logic                                adapt_enable,
    // A lead section keeps its own zero, and its magnitude goes to the engage logic
    /* verilator lint_off UNUSEDSIGNAL */
    input  notch_z_t                            lead_z,
    input  notch_z_t                            lead_z_next,
    input  logic                                z_take,
    input  logic            [    NOTCH_OPS-1:0] result_valid,
    input  notch_dot_t      [    NOTCH_OPS-1:0] result,
    input  notch_inexact_t  [    NOTCH_OPS-1:0] result_inexact,
    /* verilator lint_on UNUSEDSIGNAL */
    output notch_operands_t [    NOTCH_OPS-1:0] operands,
    output logic                                out_valid,
    output logic                                out_held,
    output notch_x_t                            out_x,
    output notch_z_t                            z,
    output notch_z_t                            z_next,
    output logic                                xf_clipped,
    output logic                                y_clipped,
    output logic                                bound_reject
);

  localparam int SUM_W = NOTCH_P_W + 2;
  localparam int SHIFT_W = 6;
  localparam int D_SCALE = NOTCH_Z_ACC_FRAC;
  localparam int SCALED_W = NOTCH_G_W + D_SCALE;
  localparam int W_W = NOTCH_V_W - (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC);
  localparam int A_CHOICES = NOTCH_A_CHOICES;
  localparam int PULL_SHIFT = 12;

  typedef logic signed [NOTCH_P_W-1:0] p_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [NOTCH_V_W-1:0] v_t;
  typedef logic signed [NOTCH_Z_ACC_W-1:0] z0_t;
  typedef logic signed [NOTCH_D_W-1:0] d_t;
  typedef logic signed [W_W-1:0] w_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef struct packed {
    logic signed [NOTCH_XF_W-1:0]     xf;
    logic signed [NOTCH_SAMPLE_W-1:0] y;
    logic                             xf_clip;
    logic                             y_sat;
  } rail_t;

  typedef struct packed {
    logic signed [NOTCH_SAMPLE_W-1:0] y;
    logic                             saturated;
  } output_t;

  localparam sum_t XF_MAX = sum_t'((1 <<< (NOTCH_XF_W - 1)) - 1);
  localparam sum_t XF_MIN = -sum_t'(1 <<< (NOTCH_XF_W - 1));
  localparam sum_t Y_MAX = sum_t'((1 <<< (NOTCH_SAMPLE_W - 1)) - 1);
  localparam scaled_t D_MAX = scaled_t'((1 <<< (NOTCH_D_W - 1)) - 1);
  localparam w_t W_MAX = w_t'(1 <<< NOTCH_Z_FRAC);
  localparam notch_dot_t BOUND = notch_dot_t'(1) <<< (2 * NOTCH_Z_FRAC);
  localparam z0_t HALF = z0_t'(1) <<< (NOTCH_Z_ACC_FRAC - 1);
  localparam z0_t REST = HALF_PLANE ? HALF : '0;
  localparam logic signed [NOTCH_Z_W-1:0] REST_Z = NOTCH_Z_W'(REST >>> (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC));
  localparam logic signed [NOTCH_Z_W-1:0] HALF_Z = NOTCH_Z_W'(HALF >>> (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC));

  logic        [NOTCH_SHIFT_W-1:0] step_size;
  logic                            keeps_state;
  p_t                              p_i;
  p_t                              p_q;
  p_t                              p_now_i;
  p_t                              p_now_q;
  notch_z_t                        z_adapt;
  logic        [    A_CHOICES-1:0] a_select;
  logic        [    A_CHOICES-1:0] inexact_i;
  logic        [    A_CHOICES-1:0] inexact_q;
  logic        [    A_CHOICES-1:0] inexact_now_i;
  logic        [    A_CHOICES-1:0] inexact_now_q;
  rail_t                           rail_i;
  rail_t                           rail_q;

  z0_t                             z0_i;
  z0_t                             z0_q;
  notch_z_t                        z_select;
  notch_xf_t                       xf;
  notch_xf_t                       xf_prev;
  notch_x_t                        y;
  logic        [NOTCH_POWER_W-1:0] power;
  logic        [      SHIFT_W-1:0] half_shift;
  logic                            adapting;
  logic signed [    NOTCH_G_W-1:0] g_i_reg;
  logic signed [    NOTCH_G_W-1:0] g_i;
  d_t                              d_i;
  d_t                              d_q;
  logic                            d_valid;
  v_t                              v_i;
  v_t                              v_q;
  w_t                              w_i;
  w_t                              w_q;
  logic                            w_large;
  logic                            pending;
  logic                            accept;
  z0_t                             pulled_i;
  z0_t                             pulled_q;
  logic                            pull;
  logic                            fixed_start;

  function automatic output_t saturate_y(input sum_t value);
    output_t out;
    out.saturated = value > Y_MAX || value < -Y_MAX;
    if (value > Y_MAX) out.y = NOTCH_SAMPLE_W'(Y_MAX);
    else if (value < -Y_MAX) out.y = -NOTCH_SAMPLE_W'(Y_MAX);
    else out.y = value[NOTCH_SAMPLE_W-1:0];
    return out;
  endfunction

  function automatic rail_t rail(
      input logic signed [NOTCH_SAMPLE_W-1:0] x, input p_t p, input logic [A_CHOICES-1:0] a_shift,
      input logic [A_CHOICES-1:0] inexact, input logic round_up, input logic held);
    sum_t    prediction;
    sum_t    feedback;
    sum_t    not_leak;
    logic    floor_only;
    sum_t    full;
    logic    high;
    logic    low;
    output_t leak_out;
    output_t high_out;
    output_t low_out;
    rail_t   out;
    prediction = sum_t'(p);
    feedback   = '0;
    for (int choice = 0; choice < A_CHOICES; choice++) begin
      if (a_shift[choice]) feedback |= prediction >>> (NOTCH_A_MIN + choice);
    end

    // Subtract the leak through the adder's carry, since -r is ~floor + 1 when r is the floor
    // and ~floor when r is one above it. The inexact flags arrive decoded for every a, so the
    // carry passes only the one-hot select that the shifted operand passes.
    floor_only  = !round_up || (inexact & a_shift) == '0;
    not_leak    = ~feedback;
    full        = held ? prediction : sum_t'(x) + prediction + not_leak + sum_t'(floor_only);
    high        = full > XF_MAX;
    low         = full < XF_MIN;
    out.xf_clip = high || low;
    out.xf      = high ? NOTCH_XF_W'(XF_MAX) : low ? NOTCH_XF_W'(XF_MIN) : full[NOTCH_XF_W-1:0];

    // Saturate each candidate of y = xf - p beside the sum, so that the clip decision only
    // picks one. Unclipped, xf - p is x - r, which skips one adder.
    leak_out    = saturate_y(sum_t'(x) + not_leak + sum_t'(floor_only));
    high_out    = saturate_y(XF_MAX - prediction);
    low_out     = saturate_y(XF_MIN - prediction);
    if (held) begin
      out.y     = '0;
      out.y_sat = 1'b0;
    end else if (high) begin
      out.y     = high_out.y;
      out.y_sat = high_out.saturated;
    end else if (low) begin
      out.y     = low_out.y;
      out.y_sat = low_out.saturated;
    end else begin
      out.y     = leak_out.y;
      out.y_sat = leak_out.saturated;
    end
    return out;
  endfunction

  // Shift to half steps and round to nearest from the last bit. The bit is added on the
  // update's own width while the floor alone decides saturation, to keep the wide add off
  // the path.
  function automatic d_t update_of(input logic signed [NOTCH_G_W-1:0] g,
                                   input logic [SHIFT_W-1:0] amount);
    scaled_t half_steps;
    scaled_t floor_value;
    logic    round_bit;
    half_steps  = (scaled_t'(g) <<< D_SCALE) >>> amount;
    floor_value = half_steps >>> 1;
    round_bit   = half_steps[0];
    if (floor_value > D_MAX || (floor_value == D_MAX && round_bit)) return NOTCH_D_W'(D_MAX);
    if (floor_value < -D_MAX && !(floor_value == -D_MAX - 1 && round_bit))
      return -NOTCH_D_W'(D_MAX);
    return floor_value[NOTCH_D_W-1:0] + NOTCH_D_W'(round_bit);
  endfunction

  function automatic logic signed [NOTCH_OPERAND_W-1:0] widen(
      input logic signed [NOTCH_SAMPLE_W-1:0] value);
    return NOTCH_OPERAND_W'(value);
  endfunction

  assign step_size   = step_shift > a ? step_shift : a;
  assign keeps_state = mode == NOTCH_AUTO || mode == NOTCH_FORCED;

  // Keep the prediction
  function automatic p_t prediction_of(input notch_dot_t value);
    return p_t'(value >>> NOTCH_Z_FRAC);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_i       <= '0;
      p_q       <= '0;
      inexact_i <= '0;
      inexact_q <= '0;
    end else begin
      if (result_valid[OP_P_I]) begin
        p_i       <= prediction_of(result[OP_P_I]);
        inexact_i <= result_inexact[OP_P_I];
      end
      if (result_valid[OP_P_Q]) begin
        p_q       <= prediction_of(result[OP_P_Q]);
        inexact_q <= result_inexact[OP_P_Q];
      end
    end
  end

  // Take a prediction that lands with its sample straight from the multiplier
  assign p_now_i = result_valid[OP_P_I] ? prediction_of(result[OP_P_I]) : p_i;
  assign p_now_q = result_valid[OP_P_Q] ? prediction_of(result[OP_P_Q]) : p_q;

  // Keep the inexact flags with each prediction, decoded beside the result routing
  assign inexact_now_i = result_valid[OP_P_I] ? result_inexact[OP_P_I] : inexact_i;
  assign inexact_now_q = result_valid[OP_P_Q] ? result_inexact[OP_P_Q] : inexact_q;

  // Decode the pole contraction ahead of the sample, which only the first sample after
  // a core reset can meet a cycle late, when its prediction is still zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_select <= '0;
    end else begin
      for (int choice = 0; choice < A_CHOICES; choice++) begin
        a_select[choice] <= a == NOTCH_A_W'(NOTCH_A_MIN + choice);
      end
    end
  end

  // Round the leak down in even samples and up in odd ones, so that its error averages to
  // zero and adds no DC to xf. Rounding to nearest would stop the leak of a small prediction.
  assign rail_i = rail(in_x.i, p_now_i, a_select, inexact_now_i, in_round_up, in_held);
  assign rail_q = rail(in_x.q, p_now_q, a_select, inexact_now_q, in_round_up, in_held);

  // Filter the sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_held   <= 1'b0;
      out_x      <= '0;
      xf         <= '0;
      xf_prev    <= '0;
      y          <= '0;
      adapting   <= 1'b0;
      half_shift <= '0;
      xf_clipped <= 1'b0;
      y_clipped  <= 1'b0;
    end else begin
      out_valid <= in_valid;
      if (in_valid) begin
        out_held   <= in_held;
        out_x      <= notching ? '{i: rail_i.y, q: rail_q.y} : in_x;
        xf_clipped <= mode != NOTCH_OFF && (rail_i.xf_clip || rail_q.xf_clip);
        y_clipped  <= notching && (rail_i.y_sat || rail_q.y_sat);
        adapting   <= ADAPT && adapt_enable && keeps_state && !in_held;
        half_shift <= SHIFT_W'(step_size) + SHIFT_W'(top_bit(power)) - SHIFT_W'(1);
        if (mode == NOTCH_OFF) begin
          xf      <= '0;
          xf_prev <= '0;
          y       <= '0;
        end else begin
          xf      <= '{i: rail_i.xf, q: rail_q.xf};
          xf_prev <= xf;
          y       <= '{i: rail_i.y, q: rail_q.y};
        end
      end
    end
  end

  // Pick the zero of the next sample
  if (ADAPT) begin : g_own_zero
    assign z_select = next_mode == NOTCH_FIXED ? next_fixed_z : next_mode == NOTCH_OFF ?
        '{i: REST_Z, q: '0} :
        '{i: z0_i[NOTCH_Z_ACC_W-1-:NOTCH_Z_W], q: z0_q[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]};
  end else begin : g_image_zero
    assign z_select = '{i: -lead_z_next.i, q: lead_z_next.q};
  end

  // Keep the zero of each sample, checked, since a fixed operand may lie outside the circle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      z_next  <= '0;
      z_adapt <= '{i: REST_Z, q: '0};
      z       <= ADAPT ? '{i: REST_Z, q: '0} : '0;
    end else begin
      if (z_take) begin
        z_next  <= z_select;
        z_adapt <= '{i: z0_i[NOTCH_Z_ACC_W-1-:NOTCH_Z_W], q: z0_q[NOTCH_Z_ACC_W-1-:NOTCH_Z_W]};
      end
      if (in_valid) begin
        if (!ADAPT) z <= '{i: -lead_z.i, q: lead_z.q};
        else if (mode == NOTCH_OFF) z <= '{i: REST_Z, q: '0};
        else if (mode == NOTCH_FIXED) z <= fixed_z;
        else z <= z_adapt;
      end
    end
  end

  // Form the pending update
  assign g_i         = result_valid[OP_G_I] ? result[OP_G_I][NOTCH_G_W-1:0] : g_i_reg;
  assign w_i         = w_t'(v_i >>> (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC));
  assign w_q         = w_t'(v_q >>> (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC));
  assign w_large     = w_i > W_MAX || w_i < -W_MAX || w_q > W_MAX || w_q < -W_MAX;
  assign accept      = !w_large && result[OP_BOUND] <= BOUND && (!HALF_PLANE || v_i >= v_t'(HALF));

  // Pull a zero whose update is refused in by 2^-12 of its radius, because a zero left on
  // the circle would refuse every later update and stay behind a swept interferer
  assign pulled_i    = z0_i - (z0_i >>> PULL_SHIFT);
  assign pulled_q    = z0_q - (z0_q >>> PULL_SHIFT);
  assign pull        = !HALF_PLANE || pulled_i >= HALF;

  // Adapt onwards from a fixed zero only inside the adaptation region
  assign fixed_start = fixed_ok && (!HALF_PLANE || fixed_z.i >= HALF_Z);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_i_reg      <= '0;
      d_i          <= '0;
      d_q          <= '0;
      d_valid      <= 1'b0;
      v_i          <= '0;
      v_q          <= '0;
      pending      <= 1'b0;
      power        <= '0;
      z0_i         <= REST;
      z0_q         <= '0;
      bound_reject <= 1'b0;
    end else begin
      bound_reject <= 1'b0;
      if (result_valid[OP_G_I]) g_i_reg <= result[OP_G_I][NOTCH_G_W-1:0];
      d_valid <= result_valid[OP_G_Q];
      if (result_valid[OP_G_Q]) begin
        d_i <= update_of(g_i, half_shift);
        d_q <= update_of(result[OP_G_Q][NOTCH_G_W-1:0], half_shift);
      end
      if (d_valid) begin
        v_i     <= v_t'(z0_i) + v_t'(d_i);
        v_q     <= v_t'(z0_q) + v_t'(d_q);
        pending <= adapting;
      end
      if (result_valid[OP_POWER] && adapting) begin
        power <= leaky_power(power, result[OP_POWER][NOTCH_POWER_W-1:0]);
      end

      // Land the update of the sample before, inside the unit circle
      if (result_valid[OP_BOUND]) begin
        pending <= 1'b0;
        if (pending && keeps_state) begin
          if (accept) begin
            z0_i <= v_i[NOTCH_Z_ACC_W-1:0];
            z0_q <= v_q[NOTCH_Z_ACC_W-1:0];
          end else begin
            bound_reject <= 1'b1;
            if (pull) begin
              z0_i <= pulled_i;
              z0_q <= pulled_q;
            end
          end
        end
      end

      // Clear or load the state with the sample
      if (in_valid && mode == NOTCH_OFF) begin
        z0_i    <= REST;
        z0_q    <= '0;
        power   <= '0;
        pending <= 1'b0;
      end else if (in_valid && mode == NOTCH_FIXED) begin
        z0_i    <= fixed_start ? NOTCH_Z_ACC_W'(fixed_z.i) <<< (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC) : REST;
        z0_q <= fixed_start ? NOTCH_Z_ACC_W'(fixed_z.q) <<< (NOTCH_Z_ACC_FRAC - NOTCH_Z_FRAC) : '0;
        pending <= 1'b0;
      end
    end
  end

  // Offer the operands
  assign operands[OP_P_I] = '{
          a0: z_select.i,
          b0: xf.i,
          a1: z_select.q,
          b1: xf.q,
          subtract: 1'b1
      };
  assign operands[OP_P_Q] = '{
          a0: z_select.i,
          b0: xf.q,
          a1: z_select.q,
          b1: xf.i,
          subtract: 1'b0
      };
  assign operands[OP_G_I] = '{
          a0: widen(y.i),
          b0: xf_prev.i,
          a1: widen(y.q),
          b1: xf_prev.q,
          subtract: 1'b0
      };
  assign operands[OP_G_Q] = '{
          a0: widen(y.q),
          b0: xf_prev.i,
          a1: widen(y.i),
          b1: xf_prev.q,
          subtract: 1'b1
      };
  assign operands[OP_POWER] = '{a0: xf.i, b0: xf.i, a1: xf.q, b1: xf.q, subtract: 1'b0};
  assign operands[OP_BOUND] = w_large ? '0 : '{
          a0: w_i[NOTCH_OPERAND_W-1:0],
          b0: w_i[NOTCH_OPERAND_W-1:0],
          a1: w_q[NOTCH_OPERAND_W-1:0],
          b1: w_q[NOTCH_OPERAND_W-1:0],
          subtract: 1'b0
      };
  assign operands[OP_MAG] = '{a0: z.i, b0: z.i, a1: z.q, b1: z.q, subtract: 1'b0};

endmodule
