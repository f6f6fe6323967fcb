// Code phase handoff pipeline

module kg_mgr_handoff
  import kg_pkg::*;
#(
    localparam int DELTA_W = 24
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic [CARR_RATE_W-1:0] in_carr_rate,
    input  logic [      DELTA_W:0] in_delta,
    input  logic [ CHIP_IDX_W-1:0] in_ref_chip,
    input  logic [CODE_FRAC_W-1:0] in_ref_frac,
    input  logic [  SEC_IDX_W-1:0] in_ref_sec,
    output logic                   out_valid,
    output logic [CODE_RATE_W-1:0] out_code_rate,
    output logic [ CHIP_IDX_W-1:0] out_chip,
    output logic [CODE_FRAC_W-1:0] out_frac,
    output logic [   MS_IDX_W-1:0] out_ms,
    output logic [  SEC_IDX_W-1:0] out_sec
);

  localparam int STAGES = 18;

  // Reciprocals rounded up: ceil(2^42 / 1540) and ceil(2^40 / 10230)
  localparam logic [31:0] RECIP_1540 = 32'd2855874358;
  localparam int RECIP_1540_SHIFT = 42;
  localparam logic [26:0] RECIP_CODE = 27'd107479143;
  localparam int RECIP_CODE_SHIFT = 40;
  localparam int CODE_DOPPLER_DIV = 1540;

  // Offset of 1,800 code periods keeps the whole-chip count positive
  localparam int CHIP_OFFSET = SECONDARY_LEN * PRIMARY_LEN;
  localparam int OFFSET_CHIPS_W = 26;
  localparam int PERIODS_W = 13;

  typedef struct packed {
    logic [CARR_RATE_W-1:0] abs_rate;
    logic                   rate_neg;
    logic [DELTA_W-1:0]     abs_delta;
    logic                   delta_neg;
    logic [CHIP_IDX_W-1:0]  ref_chip;
    logic [CODE_FRAC_W-1:0] ref_frac;
    logic [SEC_IDX_W-1:0]   ref_sec;
  } carry_t;

  logic [STAGES:0] valid;

  // Stage registers, whose later copies drop the fields already used
  /* verilator lint_off UNUSEDSIGNAL */
  carry_t c0, c1, c2, c3, c4, c5, c6, c7, c8, c9, c10;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] rate_pp_ll, rate_pp_lh, rate_pp_hl, rate_pp_hh;
  logic [32:0] rate_mid;
  logic [31:0] rate_low, rate_high;
  logic        [21:0] quotient_rate;
  logic        [21:0] quotient_rate_4;
  logic        [32:0] quotient_prod;
  logic        [33:0] quotient_limit;
  logic        [21:0] quotient_5;
  logic signed [ 1:0] quotient_step;
  logic               rem_nonzero;
  logic signed [31:0] doppler_div;
  logic [CODE_RATE_W-1:0] code_rate_7, code_rate_8, code_rate_9, code_rate_10, code_rate_11;
  logic [CODE_RATE_W-1:0] code_rate_12, code_rate_13, code_rate_14, code_rate_15, code_rate_16;
  logic [CODE_RATE_W-1:0] code_rate_17, code_rate_18;
  logic [31:0] advance_pp_ll, advance_pp_lh;
  logic [23:0] advance_pp_hl, advance_pp_hh;
  logic [32:0] advance_mid;
  logic [31:0] advance_low;
  logic [23:0] advance_high;
  logic [55:0] advance;
  logic [CODE_FRAC_W-1:0] frac_11;
  logic carry_11;
  logic [CHIP_IDX_W-1:0] chip_11;
  logic [OFFSET_CHIPS_W-1:0] advance_chips_11;
  logic [OFFSET_CHIPS_W-1:0] chips_offset;
  logic [CODE_FRAC_W-1:0] frac_12, frac_13, frac_14, frac_15, frac_16, frac_17, frac_18;
  logic [SEC_IDX_W-1:0] sec_11, sec_12, sec_13, sec_14, sec_15, sec_16, sec_17;
  logic [OFFSET_CHIPS_W-1:0] chips_13, chips_14, chips_15, chips_16;
  logic [31:0] code_pp_ll, code_pp_lh, code_pp_hl;
  logic [20:0] code_pp_hh;
  logic [32:0] code_mid;
  logic [31:0] code_low;
  logic [20:0] code_high;
  logic [PERIODS_W-1:0] quotient_code;
  logic [OFFSET_CHIPS_W-1:0] quotient_code_prod;
  logic [PERIODS_W-1:0] quotient_code_16;
  logic [CHIP_IDX_W-1:0] chip_17;
  logic [PERIODS_W-1:0] periods_17;
  logic [CHIP_IDX_W-1:0] chip_18;
  logic [MS_IDX_W-1:0] ms_18;
  logic [SEC_IDX_W-1:0] sec_18;

  // Track valid through the fixed latency
  always_ff @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else valid <= {valid[STAGES-1:0], in_valid};
  end

  // Capture inputs as magnitude and sign
  always_ff @(posedge clk) begin
    c0.abs_rate  <= in_carr_rate[CARR_RATE_W-1] ? -in_carr_rate : in_carr_rate;
    c0.rate_neg  <= in_carr_rate[CARR_RATE_W-1];
    c0.abs_delta <= in_delta[DELTA_W] ? DELTA_W'(-in_delta) : in_delta[DELTA_W-1:0];
    c0.delta_neg <= in_delta[DELTA_W];
    c0.ref_chip  <= in_ref_chip;
    c0.ref_frac  <= in_ref_frac;
    c0.ref_sec   <= in_ref_sec;
  end

  // Multiply rate by the reciprocal of 1540
  always_ff @(posedge clk) begin
    c1 <= c0;
    rate_pp_ll <= 32'(c0.abs_rate[15:0]) * 32'(RECIP_1540[15:0]);
    rate_pp_lh <= 32'(c0.abs_rate[15:0]) * 32'(RECIP_1540[31:16]);
    rate_pp_hl <= 32'(c0.abs_rate[31:16]) * 32'(RECIP_1540[15:0]);
    rate_pp_hh <= 32'(c0.abs_rate[31:16]) * 32'(RECIP_1540[31:16]);
  end

  always_ff @(posedge clk) begin
    c2 <= c1;
    rate_mid <= 33'(rate_pp_lh) + 33'(rate_pp_hl);
    rate_low <= rate_pp_ll;
    rate_high <= rate_pp_hh;
  end

  // Only the quotient bits of the products are kept
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    logic [63:0] product;
    product = {rate_high, rate_low} + {15'd0, rate_mid, 16'd0};
    c3 <= c2;
    quotient_rate <= product[RECIP_1540_SHIFT+:22];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the quotient against the remainder
  always_ff @(posedge clk) begin
    c4 <= c3;
    quotient_rate_4 <= quotient_rate;
    quotient_prod <= 33'({quotient_rate, 10'd0}) + 33'({quotient_rate, 9'd0}) + 33'({quotient_rate, 2'd0});
    quotient_limit <= 34'({quotient_rate, 10'd0}) + 34'({quotient_rate, 9'd0}) + 34'({quotient_rate, 2'd0}) +
        34'(CODE_DOPPLER_DIV);
  end

  // Both remainders are formed side by side, so the step is chosen without a compare after a subtract
  always_ff @(posedge clk) begin
    logic signed [33:0] remainder;
    logic signed [34:0] excess;
    remainder = $signed({2'b00, c4.abs_rate}) - $signed({1'b0, quotient_prod});
    excess = $signed({3'b000, c4.abs_rate}) - $signed({1'b0, quotient_limit});
    c5 <= c4;
    quotient_5 <= quotient_rate_4;
    if (remainder < 0) begin
      quotient_step <= -2'sd1;
      rem_nonzero   <= 1'b1;
    end else if (excess >= 0) begin
      quotient_step <= 2'sd1;
      rem_nonzero   <= (excess != 0);
    end else begin
      quotient_step <= 2'sd0;
      rem_nonzero   <= (remainder != 0);
    end
  end

  // Round toward minus infinity for a negative rate, as -(q + step) - rem = ~q + 1 - step - rem
  always_ff @(posedge clk) begin
    logic signed [31:0] base;
    logic signed [ 2:0] offset;
    base = $signed({10'd0, quotient_5});
    if (c5.rate_neg) begin
      base   = ~base;
      offset = 3'sd1 - 3'(quotient_step) - 3'(rem_nonzero);
    end else begin
      offset = 3'(quotient_step);
    end
    c6 <= c5;
    doppler_div <= base + 32'(offset);
  end

  always_ff @(posedge clk) begin
    c7 <= c6;
    code_rate_7 <= CODE_RATE_NOMINAL + doppler_div;
  end

  // Multiply the sample offset by the code rate
  always_ff @(posedge clk) begin
    c8 <= c7;
    code_rate_8 <= code_rate_7;
    advance_pp_ll <= 32'(c7.abs_delta[15:0]) * 32'(code_rate_7[15:0]);
    advance_pp_lh <= 32'(c7.abs_delta[15:0]) * 32'(code_rate_7[31:16]);
    advance_pp_hl <= 24'(c7.abs_delta[23:16]) * 24'(code_rate_7[15:0]);
    advance_pp_hh <= 24'(c7.abs_delta[23:16]) * 24'(code_rate_7[31:16]);
  end

  always_ff @(posedge clk) begin
    c9 <= c8;
    code_rate_9 <= code_rate_8;
    advance_mid <= 33'(advance_pp_lh) + 33'(advance_pp_hl);
    advance_low <= advance_pp_ll;
    advance_high <= advance_pp_hh;
  end

  always_ff @(posedge clk) begin
    c10 <= c9;
    code_rate_10 <= code_rate_9;
    advance <= {advance_high, advance_low} + {7'd0, advance_mid, 16'd0};
  end

  // Add the advance to the reference phase, fraction first and whole chips with the carry a stage
  // later. A negative offset adds the complement and one.
  always_ff @(posedge clk) begin
    logic [  CODE_FRAC_W:0] low;
    logic [CODE_FRAC_W-1:0] advance_frac;
    advance_frac = c10.delta_neg ? ~advance[31:0] : advance[31:0];
    low = {1'b0, c10.ref_frac} + {1'b0, advance_frac} + (CODE_FRAC_W + 1)'(c10.delta_neg);
    code_rate_11 <= code_rate_10;
    sec_11 <= c10.ref_sec;
    frac_11 <= low[CODE_FRAC_W-1:0];
    carry_11 <= low[CODE_FRAC_W];
    chip_11 <= c10.ref_chip;
    advance_chips_11 <= c10.delta_neg ? ~OFFSET_CHIPS_W'(advance[55:32]) : OFFSET_CHIPS_W'(advance[55:32]);
  end

  always_ff @(posedge clk) begin
    code_rate_12 <= code_rate_11;
    sec_12 <= sec_11;
    frac_12 <= frac_11;
    chips_offset <= OFFSET_CHIPS_W'(chip_11) + advance_chips_11 + OFFSET_CHIPS_W'(carry_11) + 26'(CHIP_OFFSET);
  end

  // Divide whole chips by the code length
  always_ff @(posedge clk) begin
    code_rate_13 <= code_rate_12;
    sec_13 <= sec_12;
    frac_13 <= frac_12;
    chips_13 <= chips_offset;
    code_pp_ll <= 32'(chips_offset[15:0]) * 32'(RECIP_CODE[15:0]);
    code_pp_lh <= 32'(chips_offset[15:0]) * 32'(RECIP_CODE[26:16]);
    code_pp_hl <= 32'(chips_offset[25:16]) * 32'(RECIP_CODE[15:0]);
    code_pp_hh <= 21'(chips_offset[25:16]) * 21'(RECIP_CODE[26:16]);
  end

  always_ff @(posedge clk) begin
    code_rate_14 <= code_rate_13;
    sec_14 <= sec_13;
    frac_14 <= frac_13;
    chips_14 <= chips_13;
    code_mid <= 33'(code_pp_lh) + 33'(code_pp_hl);
    code_low <= code_pp_ll;
    code_high <= code_pp_hh;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    logic [52:0] product;
    product = {code_high, code_low} + {4'd0, code_mid, 16'd0};
    code_rate_15 <= code_rate_14;
    sec_15 <= sec_14;
    frac_15 <= frac_14;
    chips_15 <= chips_14;
    quotient_code <= product[RECIP_CODE_SHIFT+:PERIODS_W];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Multiply back by 10230 = 8192 + 2048 - 8 - 2
  always_ff @(posedge clk) begin
    code_rate_16 <= code_rate_15;
    sec_16 <= sec_15;
    frac_16 <= frac_15;
    chips_16 <= chips_15;
    quotient_code_16 <= quotient_code;
    quotient_code_prod <= OFFSET_CHIPS_W'({quotient_code, 13'd0}) + OFFSET_CHIPS_W'({quotient_code, 11'd0}) - OFFSET_CHIPS_W'({quotient_code, 3'd0}) -
        OFFSET_CHIPS_W'({quotient_code, 1'd0});
  end

  // Correct the remainder to the code period
  always_ff @(posedge clk) begin
    logic signed [OFFSET_CHIPS_W:0] chip_raw;
    chip_raw = $signed({1'b0, chips_16}) - $signed({1'b0, quotient_code_prod});
    code_rate_17 <= code_rate_16;
    sec_17 <= sec_16;
    frac_17 <= frac_16;
    if (chip_raw < 0) begin
      chip_17 <= CHIP_IDX_W'(chip_raw + (OFFSET_CHIPS_W + 1)'(PRIMARY_LEN));
      periods_17 <= quotient_code_16 - 1'b1;
    end else if (chip_raw >= (OFFSET_CHIPS_W + 1)'(PRIMARY_LEN)) begin
      chip_17 <= CHIP_IDX_W'(chip_raw - (OFFSET_CHIPS_W + 1)'(PRIMARY_LEN));
      periods_17 <= quotient_code_16 + 1'b1;
    end else begin
      chip_17 <= CHIP_IDX_W'(chip_raw);
      periods_17 <= quotient_code_16;
    end
  end

  // Carry periods into the secondary index and find the millisecond
  always_ff @(posedge clk) begin
    logic [ PERIODS_W:0] sec_sum;
    logic [MS_IDX_W-1:0] ms;
    sec_sum = (PERIODS_W + 1)'(sec_17) + (PERIODS_W + 1)'(periods_17);
    ms = '0;
    for (int k = 1; k < MS_PER_CODE; k++) begin
      if (chip_17 >= CHIP_IDX_W'(k * CHIPS_PER_MS)) ms = MS_IDX_W'(k);
    end
    code_rate_18 <= code_rate_17;
    frac_18 <= frac_17;
    chip_18 <= chip_17;
    ms_18 <= ms;
    if (sec_sum >= (PERIODS_W + 1)'(2 * SECONDARY_LEN))
      sec_18 <= SEC_IDX_W'(sec_sum - (PERIODS_W + 1)'(2 * SECONDARY_LEN));
    else if (sec_sum >= (PERIODS_W + 1)'(SECONDARY_LEN))
      sec_18 <= SEC_IDX_W'(sec_sum - (PERIODS_W + 1)'(SECONDARY_LEN));
    else sec_18 <= SEC_IDX_W'(sec_sum);
  end

  assign out_valid = valid[STAGES];
  assign out_code_rate = code_rate_18;
  assign out_chip = chip_18;
  assign out_frac = frac_18;
  assign out_ms = ms_18;
  assign out_sec = sec_18;

endmodule
