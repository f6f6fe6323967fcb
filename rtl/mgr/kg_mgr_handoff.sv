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
  logic        [21:0] quotient_fixed;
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
  logic signed [57:0] phase_fixed;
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
  end

  always_ff @(posedge clk) begin
    logic signed [33:0] remainder;
    remainder = $signed({2'b00, c4.abs_rate}) - $signed({1'b0, quotient_prod});
    c5 <= c4;
    if (remainder < 0) begin
      quotient_fixed <= quotient_rate_4 - 1'b1;
      rem_nonzero <= 1'b1;
    end else if (remainder >= 34'(CODE_DOPPLER_DIV)) begin
      quotient_fixed <= quotient_rate_4 + 1'b1;
      rem_nonzero <= (remainder != 34'(CODE_DOPPLER_DIV));
    end else begin
      quotient_fixed <= quotient_rate_4;
      rem_nonzero <= (remainder != 0);
    end
  end

  // Round toward minus infinity for a negative rate
  always_ff @(posedge clk) begin
    c6 <= c5;
    if (c5.rate_neg) doppler_div <= -$signed({10'd0, quotient_fixed}) - $signed({31'd0, rem_nonzero});
    else doppler_div <= $signed({10'd0, quotient_fixed});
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

  // Add the advance to the reference phase
  always_ff @(posedge clk) begin
    logic signed [57:0] reference;
    reference = $signed({12'd0, c10.ref_chip, c10.ref_frac});
    code_rate_11 <= code_rate_10;
    sec_11 <= c10.ref_sec;
    if (c10.delta_neg) phase_fixed <= reference - $signed({2'b00, advance});
    else phase_fixed <= reference + $signed({2'b00, advance});
  end

  always_ff @(posedge clk) begin
    code_rate_12 <= code_rate_11;
    sec_12 <= sec_11;
    frac_12 <= phase_fixed[31:0];
    chips_offset <= OFFSET_CHIPS_W'(phase_fixed[57:32] + 26'(CHIP_OFFSET));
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
