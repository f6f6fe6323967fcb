// Lane late-update correction

module kg_lane_late_fix
  import kg_pkg::*;
(
    input logic              clk,
          kg_late_fix_if.fix late_fix
);

  localparam int LATE_W = 8;
  localparam int FACTOR_W = CARR_RATE_W + 1;
  localparam int FACTOR_SPLIT = 17;
  localparam int BOTTOM_W = FACTOR_SPLIT + 5;
  localparam int TOP_W = FACTOR_W - FACTOR_SPLIT + 5;
  localparam int SUM_W = 44;
  localparam int TERMS = 9;
  localparam int LOW_SUM_W = CARR_PHASE_W + 4;
  localparam int STEP_W = SUM_W - CARR_PHASE_W;
  localparam int CHIP_OFS_W = SUM_W - CODE_FRAC_W;
  localparam logic [SEC_IDX_W-1:0] LAST_SEC = SEC_IDX_W'(SECONDARY_LEN - 1);

  typedef logic [TERMS-1:0][SUM_W-1:0] terms_t;

  function automatic logic signed [4:0] nibble(input logic [3:0] value);
    return $signed({1'b0, value});
  endfunction

  // Multiply the unsigned bottom or the signed top of a factor by a lateness nibble
  function automatic logic signed [BOTTOM_W-1:0] bottom_product(
      input logic [FACTOR_SPLIT-1:0] bottom, input logic [3:0] value);
    return BOTTOM_W'($signed({1'b0, bottom})) * BOTTOM_W'(nibble(value));
  endfunction

  function automatic logic signed [TOP_W-1:0] top_product(
      input logic signed [FACTOR_W-FACTOR_SPLIT-1:0] top, input logic [3:0] value);
    return TOP_W'(top) * TOP_W'(nibble(value));
  endfunction

  // Place the product of a factor half and a lateness nibble at its weight
  function automatic logic [SUM_W-1:0] bottom_term(input logic signed [BOTTOM_W-1:0] part,
                                                   input int digit);
    return SUM_W'(part) << (4 * digit);
  endfunction

  function automatic logic [SUM_W-1:0] top_term(input logic signed [TOP_W-1:0] part,
                                                input int digit);
    return SUM_W'(part) << (FACTOR_SPLIT + 4 * digit);
  endfunction

  // Add the terms below the phase, keeping the carries out
  function automatic logic [LOW_SUM_W-1:0] low_sum(input terms_t terms);
    logic [LOW_SUM_W-1:0] sum;
    sum = '0;
    for (int term = 0; term < TERMS; term++) begin
      sum = sum + LOW_SUM_W'(terms[term][CARR_PHASE_W-1:0]);
    end
    return sum;
  endfunction

  // Add the terms above the phase, without the carries from below
  function automatic logic [STEP_W-1:0] high_sum(input terms_t terms);
    logic [STEP_W-1:0] sum;
    sum = '0;
    for (int term = 0; term < TERMS; term++) begin
      sum = sum + terms[term][SUM_W-1:CARR_PHASE_W];
    end
    return sum;
  endfunction

  // Stage C
  logic signed [CARR_RATE_W:0] c_cmd_carr_factor;
  logic signed [CODE_RATE_W:0] c_cmd_code_factor;
  logic signed [CARR_RATE_W:0] c_loop_carr_factor;
  logic signed [CODE_RATE_W:0] c_loop_code_factor;
  logic [LATE_W-1:0] c_cmd_carr_lateness[2];
  logic [LATE_W-1:0] c_cmd_code_lateness[2];
  logic [LATE_W-1:0] c_loop_carr_lateness[2];
  logic [LATE_W-1:0] c_loop_code_lateness[2];

  // Stage D
  logic signed [BOTTOM_W-1:0] d_cmd_carr_bottom[2];
  logic signed [TOP_W-1:0] d_cmd_carr_top[2];
  logic signed [BOTTOM_W-1:0] d_cmd_code_bottom[2];
  logic signed [TOP_W-1:0] d_cmd_code_top[2];
  logic signed [BOTTOM_W-1:0] d_loop_carr_bottom[2];
  logic signed [TOP_W-1:0] d_loop_carr_top[2];
  logic signed [BOTTOM_W-1:0] d_loop_code_bottom[2];
  logic signed [TOP_W-1:0] d_loop_code_top[2];
  terms_t d_phase_terms;
  terms_t d_code_terms;
  logic [CHIP_IDX_W-1:0] d_ms_base;

  // Stage E
  nco_state_t e_state;
  logic [STEP_W-1:0] e_phase_high;
  logic [3:0] e_phase_carry;
  logic [CHIP_OFS_W-1:0] e_code_high;
  logic [3:0] e_code_carry;
  logic signed [STEP_W-1:0] e_cycles_step;
  logic signed [CHIP_OFS_W-1:0] e_chip_ofs;
  logic signed [CHIP_IDX_W:0] e_chip_in_ms;
  logic signed [CHIP_IDX_W+1:0] e_chip_moved;
  logic signed [CHIP_IDX_W+1:0] e_ms_moved;
  nco_state_t e_next_state;

  // Register the late factors
  // Only the lateness is gated, so the control stays off the wide factor paths. A lateness of zero gives a
  // zero correction.
  always_ff @(posedge clk) begin
    c_cmd_carr_factor  <= late_fix.cmd_carr_factor;
    c_cmd_code_factor  <= late_fix.cmd_code_factor;
    c_loop_carr_factor <= late_fix.loop_carr_factor;
    c_loop_code_factor <= late_fix.loop_code_factor;
  end

  // Give each factor half of each product a lateness copy, which keeps the load on each bit low
  (* keep *)
  always_ff @(posedge clk) begin
    for (int copy = 0; copy < 2; copy++) begin
      c_cmd_carr_lateness[copy]  <= late_fix.cmd_late ? late_fix.cmd_lateness : '0;
      c_cmd_code_lateness[copy]  <= late_fix.cmd_late ? late_fix.cmd_lateness : '0;
      c_loop_carr_lateness[copy] <= late_fix.loop_late ? late_fix.loop_lateness : '0;
      c_loop_code_lateness[copy] <= late_fix.loop_late ? late_fix.loop_lateness : '0;
    end
  end

  // Find the first chip of the millisecond
  always_ff @(posedge clk) begin
    d_ms_base <= (CHIP_IDX_W'(late_fix.ms_idx) << 10) - CHIP_IDX_W'(late_fix.ms_idx);
  end

  // Multiply each factor half by each lateness nibble
  // The factor is split so that no product carries over its full width in this stage.
  always_ff @(posedge clk) begin
    for (int digit = 0; digit < 2; digit++) begin
      d_cmd_carr_bottom[digit] <= bottom_product(
          c_cmd_carr_factor[FACTOR_SPLIT-1:0], c_cmd_carr_lateness[0][4*digit+:4]
      );
      d_cmd_carr_top[digit] <= top_product(
          c_cmd_carr_factor[FACTOR_W-1:FACTOR_SPLIT], c_cmd_carr_lateness[1][4*digit+:4]
      );
      d_cmd_code_bottom[digit] <= bottom_product(
          c_cmd_code_factor[FACTOR_SPLIT-1:0], c_cmd_code_lateness[0][4*digit+:4]
      );
      d_cmd_code_top[digit] <= top_product(
          c_cmd_code_factor[FACTOR_W-1:FACTOR_SPLIT], c_cmd_code_lateness[1][4*digit+:4]
      );
      d_loop_carr_bottom[digit] <= bottom_product(
          c_loop_carr_factor[FACTOR_SPLIT-1:0], c_loop_carr_lateness[0][4*digit+:4]
      );
      d_loop_carr_top[digit] <= top_product(
          c_loop_carr_factor[FACTOR_W-1:FACTOR_SPLIT], c_loop_carr_lateness[1][4*digit+:4]
      );
      d_loop_code_bottom[digit] <= bottom_product(
          c_loop_code_factor[FACTOR_SPLIT-1:0], c_loop_code_lateness[0][4*digit+:4]
      );
      d_loop_code_top[digit] <= top_product(
          c_loop_code_factor[FACTOR_W-1:FACTOR_SPLIT], c_loop_code_lateness[1][4*digit+:4]
      );
    end
  end

  // Gather the phases and the products at their weights
  always_comb begin
    d_phase_terms[0] = SUM_W'(late_fix.state.carr_phase);
    d_code_terms[0]  = SUM_W'(late_fix.state.code_frac);
    for (int digit = 0; digit < 2; digit++) begin
      d_phase_terms[1+digit] = bottom_term(d_cmd_carr_bottom[digit], digit);
      d_phase_terms[3+digit] = top_term(d_cmd_carr_top[digit], digit);
      d_phase_terms[5+digit] = bottom_term(d_loop_carr_bottom[digit], digit);
      d_phase_terms[7+digit] = top_term(d_loop_carr_top[digit], digit);
      d_code_terms[1+digit]  = bottom_term(d_cmd_code_bottom[digit], digit);
      d_code_terms[3+digit]  = top_term(d_cmd_code_top[digit], digit);
      d_code_terms[5+digit]  = bottom_term(d_loop_code_bottom[digit], digit);
      d_code_terms[7+digit]  = top_term(d_loop_code_top[digit], digit);
    end
  end

  // Add the terms, split at the phase
  always_ff @(posedge clk) begin
    e_state                             <= late_fix.state;
    {e_phase_carry, e_state.carr_phase} <= low_sum(d_phase_terms);
    e_phase_high                        <= high_sum(d_phase_terms);
    {e_code_carry, e_state.code_frac}   <= low_sum(d_code_terms);
    e_code_high                         <= high_sum(d_code_terms);
    e_chip_in_ms                        <= $signed({1'b0, late_fix.state.chip_idx - d_ms_base});
  end

  // Carry the phase sums into the whole cycles and chips
  // The sums are split at the phase a stage earlier, so no carry runs the full 44 bits in one cycle.
  assign e_cycles_step = e_phase_high + STEP_W'(e_phase_carry);
  assign e_chip_ofs    = e_code_high + CHIP_OFS_W'(e_code_carry);

  // Move the chip index by the whole chips of the correction
  assign e_chip_moved = $signed({2'b00, e_state.chip_idx}) + (CHIP_IDX_W + 2)'(e_chip_ofs);
  assign e_ms_moved   = (CHIP_IDX_W + 2)'(e_chip_in_ms) + (CHIP_IDX_W + 2)'(e_chip_ofs);

  always_comb begin
    e_next_state = e_state;
    e_next_state.carr_cycles = e_state.carr_cycles + CARR_CYCLES_W'(e_cycles_step);
    if (e_chip_moved < 0) begin
      e_next_state.chip_idx = CHIP_IDX_W'(e_chip_moved + (CHIP_IDX_W + 2)'(PRIMARY_LEN));
      e_next_state.sec_idx  = (e_state.sec_idx == '0) ? LAST_SEC : e_state.sec_idx - 1'b1;
    end else if (e_chip_moved >= (CHIP_IDX_W + 2)'(PRIMARY_LEN)) begin
      e_next_state.chip_idx = CHIP_IDX_W'(e_chip_moved - (CHIP_IDX_W + 2)'(PRIMARY_LEN));
      e_next_state.sec_idx  = (e_state.sec_idx == LAST_SEC) ? '0 : e_state.sec_idx + 1'b1;
    end else begin
      e_next_state.chip_idx = CHIP_IDX_W'(e_chip_moved);
    end
    if (e_ms_moved < 0) begin
      e_next_state.ms_idx = (e_state.ms_idx == '0) ? MS_IDX_W'(MS_PER_CODE - 1) : e_state.ms_idx - 1'b1;
    end else if (e_ms_moved >= (CHIP_IDX_W + 2)'(CHIPS_PER_MS)) begin
      e_next_state.ms_idx = (e_state.ms_idx == MS_IDX_W'(MS_PER_CODE - 1)) ? '0 : e_state.ms_idx + 1'b1;
    end
  end

  assign late_fix.fixed_state = e_next_state;

endmodule
