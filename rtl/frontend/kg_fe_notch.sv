// Notch cascade of one antenna

module kg_fe_notch
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_fe_notch_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_held,
    input  cplx_sample_t                    in_sample,
    input  logic                            take_settings,
    input  notch_cfg_t                      cfg,
    output logic                            out_valid,
    output cplx_sample_t                    out_sample,
    output logic                            out_flag,
    output logic          [NOTCH_UNITS-1:0] out_notching,
    output logic          [NOTCH_UNITS-1:0] out_change,
    output notch_status_t                   status
);

  localparam int PAIR = REAL_IF_INPUT ? 2 : 1;
  localparam logic [NOTCH_STEP_W-1:0] STEP_IDLE = '1;
  localparam int FIXED_W = NOTCH_Z_W + 1;
  localparam int FIXED_SQUARE_W = 2 * NOTCH_Z_FRAC + 2;
  localparam logic [FIXED_W-1:0] FIXED_LIMIT = FIXED_W'(1 << NOTCH_Z_FRAC);
  localparam logic [FIXED_SQUARE_W-1:0] FIXED_BOUND = FIXED_SQUARE_W'(1) << (2 * NOTCH_Z_FRAC);
  localparam int SETTLE_W = 32;
  // A lite pair's zero rests at 0.5
  localparam logic signed [NOTCH_Z_W-1:0] REST_Z = REAL_IF_INPUT ? NOTCH_Z_W'(1 << (NOTCH_Z_FRAC - 1)) : '0;

  notch_cfg_t                                                         settings;
  logic            [   NOTCH_UNITS-1:0]                               fixed_ok;
  notch_z_t        [   NOTCH_UNITS-1:0]                               fixed_zero;
  logic            [   NOTCH_UNITS-1:0]                               reject;
  logic            [NOTCH_SECTIONS-1:0]                               zero_prediction;
  logic            [   NOTCH_UNITS-1:0][               NOTCH_A_W-1:0] a_limit;

  logic            [  NOTCH_STEP_W-1:0]                               step;
  logic            [  NOTCH_STEP_W-1:0]                               step_now;
  notch_issue_t    [    NOTCH_DOTS-1:0]                               issue_tag;
  logic            [    NOTCH_DOTS-1:0][NOTCH_SECTIONS*NOTCH_OPS-1:0] issue_select;
  notch_operands_t [    NOTCH_DOTS-1:0]                               issue_operands;
  logic            [    NOTCH_DOTS-1:0][NOTCH_SECTIONS*NOTCH_OPS-1:0] operand_select;
  logic            [    NOTCH_DOTS-1:0][NOTCH_SECTIONS*NOTCH_OPS-1:0] product_select;
  logic            [    NOTCH_DOTS-1:0][NOTCH_SECTIONS*NOTCH_OPS-1:0] result_select;
  notch_dot_t      [    NOTCH_DOTS-1:0]                               dot_result;
  notch_inexact_t  [    NOTCH_DOTS-1:0]                               dot_inexact;

  logic            [NOTCH_SECTIONS-1:0]                               section_in_valid;
  logic            [NOTCH_SECTIONS-1:0]                               section_in_held;
  logic                                                               sample_odd;
  logic            [NOTCH_SECTIONS-1:0]                               section_in_odd;
  logic            [NOTCH_SECTIONS-1:0]                               section_round_up;
  notch_x_t        [NOTCH_SECTIONS-1:0]                               section_in_x;
  logic            [NOTCH_SECTIONS-1:0]                               section_notching;
  logic            [NOTCH_SECTIONS-1:0]                               section_adapt;
  logic            [NOTCH_SECTIONS-1:0]                               z_take;
  logic            [NOTCH_SECTIONS-1:0][               NOTCH_OPS-1:0] result_valid;
  notch_dot_t      [NOTCH_SECTIONS-1:0][               NOTCH_OPS-1:0] result;
  notch_inexact_t  [NOTCH_SECTIONS-1:0][               NOTCH_OPS-1:0] result_inexact;
  notch_operands_t [NOTCH_SECTIONS-1:0][               NOTCH_OPS-1:0] operands;
  logic            [NOTCH_SECTIONS-1:0]                               section_out_valid;
  logic            [NOTCH_SECTIONS-1:0]                               section_out_held;
  notch_x_t        [NOTCH_SECTIONS-1:0]                               section_out_x;
  notch_z_t        [NOTCH_SECTIONS-1:0]                               section_z;
  notch_z_t        [NOTCH_SECTIONS-1:0]                               section_z_next;
  logic            [NOTCH_SECTIONS-1:0]                               xf_clipped;
  logic            [NOTCH_SECTIONS-1:0]                               y_clipped;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [NOTCH_SECTIONS-1:0]                               bound_reject;

  notch_mode_e     [   NOTCH_UNITS-1:0]                               unit_mode;
  logic            [   NOTCH_UNITS-1:0]                               notching_next;
  logic            [   NOTCH_UNITS-1:0]                               notching;
  logic            [   NOTCH_UNITS-1:0]                               changed;
  logic            [   NOTCH_UNITS-1:0]                               engaged;
  logic            [   NOTCH_UNITS-1:0][            NOTCH_HOLD_W-1:0] run;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   NOTCH_UNITS-1:0][                 COUNT_W-1:0] engage_count;
  logic            [   NOTCH_UNITS-1:0]                               unit_xf_clipped;
  logic            [   NOTCH_UNITS-1:0]                               unit_y_clipped;

  logic                                                               any_notching;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                               requant_clipped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [  NOTCH_GAIN_W-1:0]                               requant_gain;
  logic            [       COUNT_W-1:0]                               requant_clip_count;
  logic                                                               output_step;
  logic            [      SETTLE_W-1:0]                               since_notch;
  logic                                                               notched_once;
  logic            [   NOTCH_UNITS-1:0]                               unit_notching;
  logic            [   NOTCH_UNITS-1:0]                               unit_xf_limit;
  logic            [   NOTCH_UNITS-1:0][                 COUNT_W-1:0] unit_clip_count;
  notch_z_t        [   NOTCH_UNITS-1:0]                               unit_z;

  // Take every setting at a slot start, for the next sample
  always_ff @(posedge clk) begin
    if (!rst_n) settings <= '0;
    else if (take_settings) settings <= cfg;
  end

  // Keep each pole contraction within its range, ready for the section
  for (genvar unit = 0; unit < NOTCH_UNITS; unit++) begin : g_a
    always_ff @(posedge clk) begin
      if (!rst_n) a_limit[unit] <= NOTCH_A_W'(NOTCH_A_MIN);
      else if (take_settings) begin
        if (cfg.unit[unit].a < NOTCH_A_W'(NOTCH_A_MIN)) a_limit[unit] <= NOTCH_A_W'(NOTCH_A_MIN);
        else if (cfg.unit[unit].a > NOTCH_A_W'(NOTCH_A_MAX))
          a_limit[unit] <= NOTCH_A_W'(NOTCH_A_MAX);
        else a_limit[unit] <= cfg.unit[unit].a;
      end
    end
  end

  // Check each fixed zero against the unit circle
  for (genvar unit = 0; unit < NOTCH_UNITS; unit++) begin : g_fixed
    logic [FIXED_W-1:0] magnitude_i;
    logic [FIXED_W-1:0] magnitude_q;
    logic [FIXED_SQUARE_W-1:0] square_sum;
    logic in_disk;

    assign magnitude_i = settings.unit[unit].fixed_z.i < 0 ?
        FIXED_W'(-FIXED_W'(settings.unit[unit].fixed_z.i)) : FIXED_W'(settings.unit[unit].fixed_z.i);
    assign magnitude_q = settings.unit[unit].fixed_z.q < 0 ?
        FIXED_W'(-FIXED_W'(settings.unit[unit].fixed_z.q)) : FIXED_W'(settings.unit[unit].fixed_z.q);
    assign square_sum = FIXED_SQUARE_W'(magnitude_i[NOTCH_Z_FRAC:0] * magnitude_i[NOTCH_Z_FRAC:0]) +
        FIXED_SQUARE_W'(magnitude_q[NOTCH_Z_FRAC:0] * magnitude_q[NOTCH_Z_FRAC:0]);
    assign in_disk = magnitude_i <= FIXED_LIMIT && magnitude_q <= FIXED_LIMIT && square_sum <= FIXED_BOUND;

    // Keep the checked zero with its verdict, so both always match
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fixed_ok[unit]   <= 1'b1;
        fixed_zero[unit] <= '0;
      end else begin
        fixed_ok[unit]   <= in_disk;
        fixed_zero[unit] <= in_disk ? settings.unit[unit].fixed_z : '0;
      end
    end

    assign reject[unit] = settings.unit[unit].mode == NOTCH_FIXED && !fixed_ok[unit];
  end

  // Count the steps of the sample
  assign step_now = in_valid ? '0 : step;

  always_ff @(posedge clk) begin
    if (!rst_n) step <= STEP_IDLE;
    else if (in_valid) step <= NOTCH_STEP_W'(1);
    else if (step != STEP_IDLE) step <= step + 1'b1;
  end

  // Share the multipliers on a fixed schedule
  for (genvar dot = 0; dot < NOTCH_DOTS; dot++) begin : g_dot
    notch_issue_t upcoming;

    assign upcoming = step_now == STEP_IDLE ? '0 : notch_schedule(step_now + 1'b1, dot);

    // Decode the operand select a cycle early, so the multiplier sees a flat AND-OR
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        issue_tag[dot]    <= '0;
        issue_select[dot] <= '0;
      end else begin
        issue_tag[dot]    <= upcoming;
        issue_select[dot] <= '0;
        if (upcoming.valid)
          issue_select[dot][int'(upcoming.section)*NOTCH_OPS+int'(upcoming.op)] <= 1'b1;
      end
    end

    // Follow each result with its decoded destination
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        operand_select[dot] <= '0;
        product_select[dot] <= '0;
        result_select[dot]  <= '0;
      end else begin
        operand_select[dot] <= issue_select[dot];
        product_select[dot] <= operand_select[dot];
        result_select[dot]  <= product_select[dot];
      end
    end

    always_comb begin
      issue_operands[dot] = '0;
      for (int section = 0; section < NOTCH_SECTIONS; section++) begin
        for (int op = 0; op < NOTCH_OPS; op++) begin
          if (issue_select[dot][section*NOTCH_OPS+op]) issue_operands[dot] |= operands[section][op];
        end
      end
    end

    kg_fe_notch_dot u_dot (
        .clk            (clk),
        .rst_n          (rst_n),
        .issue_tag      (issue_tag[dot]),
        .operands       (issue_operands[dot]),
        .zero_prediction(zero_prediction),
        .result         (dot_result[dot])
    );

    // Flag inexact leaks beside the routing, to keep the decode off the recursion's carry
    assign dot_inexact[dot] = inexact_of(dot_result[dot][NOTCH_Z_FRAC+:NOTCH_A_MAX]);
  end

  // Route the results back
  always_comb begin
    result_valid   = '0;
    result         = '0;
    result_inexact = '0;
    z_take         = '0;
    for (int dot = 0; dot < NOTCH_DOTS; dot++) begin
      for (int section = 0; section < NOTCH_SECTIONS; section++) begin
        for (int op = 0; op < NOTCH_OPS; op++) begin
          if (result_select[dot][section*NOTCH_OPS+op]) begin
            result_valid[section][op]   = 1'b1;
            result[section][op]         = dot_result[dot];
            result_inexact[section][op] = dot_inexact[dot];
          end
        end
        if (issue_tag[dot].valid && issue_tag[dot].section == NOTCH_SECTION_W'(section) &&
            issue_tag[dot].op == OP_P_I) begin
          z_take[section] = 1'b1;
        end
      end
    end
  end

  // Follow the parity of the sample number. Every slot brings exactly one sample, and the
  // slot timer's count starts from zero at a core reset as this does.
  always_ff @(posedge clk) begin
    if (!rst_n) sample_odd <= 1'b0;
    else if (in_valid) sample_odd <= !sample_odd;
  end

  // Chain the sections
  assign section_in_valid[0] = in_valid;
  assign section_in_held[0] = in_held;
  assign section_in_odd[0] = sample_odd;
  assign section_in_x[0] = '{
          i: NOTCH_SAMPLE_W'(in_sample.i) <<< NOTCH_SAMPLE_FRAC,
          q: NOTCH_SAMPLE_W'(in_sample.q) <<< NOTCH_SAMPLE_FRAC
      };

  for (genvar section = 0; section < NOTCH_SECTIONS; section++) begin : g_section
    localparam int UNIT = section / PAIR;
    localparam bit LEAD = section % PAIR == 0;
    // The survey's first prediction is selected in the slot_start cycle itself, from
    // the settings being taken, and registered before it reaches a multiplier
    localparam bit NEXT_FROM_PORT = !REAL_IF_INPUT && section == 0;

    if (section > 0) begin : g_chain
      assign section_in_valid[section] = section_out_valid[section-1];
      assign section_in_held[section]  = section_out_held[section-1];
      assign section_in_x[section]     = section_out_x[section-1];

      // Carry the parity along with the sample
      always_ff @(posedge clk) begin
        if (!rst_n) section_in_odd[section] <= 1'b0;
        else if (section_in_valid[section-1]) section_in_odd[section] <= section_in_odd[section-1];
      end
    end

    // A lite image rounds its leak up in the other samples, so the pair's errors cancel at fs/2
    assign section_round_up[section] = section_in_odd[section] ^ !LEAD;

    assign zero_prediction[section]  = reject[UNIT];

    // A lead notches from its own state, its image from the lead's
    assign section_notching[section] = LEAD ? notching_next[UNIT] : notching[UNIT];

    // The second unit in auto adapts only while the first notches
    if (UNIT == 0) begin : g_first
      assign section_adapt[section] = 1'b1;
    end else begin : g_later
      assign section_adapt[section] = settings.unit[UNIT].mode == NOTCH_FORCED || notching[0];
    end

    kg_fe_notch_section #(
        .ADAPT     (LEAD),
        .HALF_PLANE(REAL_IF_INPUT && LEAD)
    ) u_section (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (section_in_valid[section]),
        .in_held       (section_in_held[section]),
        .in_round_up   (section_round_up[section]),
        .in_x          (section_in_x[section]),
        .mode          (unit_mode[UNIT]),
        .next_mode     (NEXT_FROM_PORT ? cfg.unit[UNIT].mode : settings.unit[UNIT].mode),
        .next_fixed_z  (NEXT_FROM_PORT ? cfg.unit[UNIT].fixed_z : settings.unit[UNIT].fixed_z),
        .a             (a_limit[UNIT]),
        .step_shift    (settings.unit[UNIT].step_shift),
        .fixed_z       (fixed_zero[UNIT]),
        .fixed_ok      (fixed_ok[UNIT]),
        .notching      (section_notching[section]),
        .adapt_enable  (section_adapt[section]),
        .lead_z        (section_z[UNIT*PAIR]),
        .lead_z_next   (section_z_next[UNIT*PAIR]),
        .z_take        (z_take[section]),
        .result_valid  (result_valid[section]),
        .result        (result[section]),
        .result_inexact(result_inexact[section]),
        .operands      (operands[section]),
        .out_valid     (section_out_valid[section]),
        .out_held      (section_out_held[section]),
        .out_x         (section_out_x[section]),
        .z             (section_z[section]),
        .z_next        (section_z_next[section]),
        .xf_clipped    (xf_clipped[section]),
        .y_clipped     (y_clipped[section]),
        .bound_reject  (bound_reject[section])
    );
  end

  // Hold a later unit in auto as off while the first does not notch, so that it never stays engaged on a
  // zero that stopped adapting. Every use of this mode sees the first unit's notching of its own sample,
  // except the next zero, which is picked before the first unit has decided. That zero takes the set mode
  // instead, which is right whenever the next sample is not held off and unused when it is.
  for (genvar unit = 0; unit < NOTCH_UNITS; unit++) begin : g_mode
    if (unit == 0) begin : g_first
      assign unit_mode[unit] = settings.unit[unit].mode;
    end else begin : g_later
      assign unit_mode[unit] = settings.unit[unit].mode == NOTCH_AUTO && !notching[0] ? NOTCH_OFF :
          settings.unit[unit].mode;
    end
  end

  for (genvar unit = 0; unit < NOTCH_UNITS; unit++) begin : g_unit
    localparam int LEAD = unit * PAIR;

    kg_fe_notch_engage u_engage (
        .clk              (clk),
        .rst_n            (rst_n),
        .arrive           (section_in_valid[LEAD]),
        .cfg_mode         (unit_mode[unit]),
        .cfg_on_threshold (settings.unit[unit].on_threshold),
        .cfg_off_threshold(settings.unit[unit].off_threshold),
        .cfg_hold         (settings.unit[unit].hold),
        .magnitude_valid  (result_valid[LEAD][OP_MAG]),
        .magnitude        (NOTCH_MAG_W'(result[LEAD][OP_MAG] >>> (2 * NOTCH_Z_FRAC - 16))),
        .notching_next    (notching_next[unit]),
        .notching         (notching[unit]),
        .changed          (changed[unit]),
        .engaged          (engaged[unit]),
        .run              (run[unit]),
        .engage_count     (engage_count[unit])
    );

    assign unit_xf_clipped[unit] = |xf_clipped[LEAD+:PAIR];
    assign unit_y_clipped[unit]  = |y_clipped[LEAD+:PAIR];
  end

  assign any_notching = |notching;

  kg_fe_requant u_requant (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (section_out_valid[NOTCH_SECTIONS-1]),
      .in_held      (section_out_held[NOTCH_SECTIONS-1]),
      .in_c         (section_out_x[NOTCH_SECTIONS-1]),
      .bypass       (in_sample),
      .notching     (any_notching),
      .level        (settings.level),
      .gain_override(settings.gain_override),
      .gain_value   (settings.gain_value),
      .out_valid    (out_valid),
      .out_sample   (out_sample),
      .out_clipped  (requant_clipped),
      .gain         (requant_gain),
      .clip_count   (requant_clip_count)
  );

  // Report with the output sample
  always_ff @(posedge clk) begin
    if (!rst_n) output_step <= 1'b0;
    else output_step <= section_out_valid[NOTCH_SECTIONS-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_flag     <= 1'b0;
      out_notching <= '0;
      out_change   <= '0;
      since_notch  <= '0;
      notched_once <= 1'b0;
    end else begin
      out_change <= '0;
      if (output_step) begin
        out_notching <= notching;
        out_change   <= changed;
        if (any_notching) begin
          since_notch  <= '0;
          notched_once <= 1'b1;
          out_flag     <= 1'b1;
        end else begin
          if (since_notch != '1) since_notch <= since_notch + 1'b1;
          out_flag <= notched_once && {1'b0, since_notch} + 1'b1 <= {1'b0, settings.settle};
        end
      end
    end
  end

  // Keep the unit status
  for (genvar unit = 0; unit < NOTCH_UNITS; unit++) begin : g_status
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unit_notching[unit]   <= 1'b0;
        unit_xf_limit[unit]   <= 1'b0;
        unit_clip_count[unit] <= '0;
        unit_z[unit]          <= '{i: REST_Z, q: '0};
      end else if (output_step) begin
        unit_notching[unit] <= notching[unit];
        unit_z[unit]        <= section_z[unit*PAIR];
        if (unit_xf_clipped[unit]) unit_xf_limit[unit] <= 1'b1;
        if (unit_y_clipped[unit] && unit_clip_count[unit] != '1)
          unit_clip_count[unit] <= unit_clip_count[unit] + 1'b1;
      end
    end

    assign status.unit[unit] = '{
            notching: unit_notching[unit],
            xf_limit: unit_xf_limit[unit],
            engage_count: engage_count[unit],
            clip_count: unit_clip_count[unit],
            z: unit_z[unit]
        };
  end

  assign status.flag       = out_flag;
  assign status.gain       = requant_gain;
  assign status.clip_count = requant_clip_count;

endmodule
