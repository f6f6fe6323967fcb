// Carrier wipe and replica products

module kg_lane_replica
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int FETCH_LATENCY = 2,
    localparam int PRODUCT_W     = 15
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  slot_t                          in_slot,
    input  sample_n_t                      in_sample_n,
    input  cplx_sample_t                   in_sample,
    input  logic         [            4:0] in_carr_index,
    input  logic         [CODE_FRAC_W-1:0] in_code_frac,
    input  logic signed  [ SUBC_OFS_W-1:0] in_subc_ofs,
    input  logic         [   MS_IDX_W-1:0] in_ms_idx,
    input  logic         [  SEC_IDX_W-1:0] in_sec_idx,
    input  gen_t                           in_gen,
    input  logic         [  ANTENNA_W-1:0] in_antenna,
    input  logic         [  SPACING_W-1:0] in_code_spacing,
    input  logic         [  SPACING_W-1:0] in_subc_spacing,
    input  logic                           in_active,
    input  logic                           in_accumulate,
    input  logic                           in_restart,
    input  logic                           in_last,
    input  logic                           in_epoch,
    input  logic                           chip_valid,
    // Only the prompt data chip is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [            2:0] data_chips,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [            2:0] pilot_chips,
    input  logic                           sec_chip,
    input  logic                           chips_ok,
    output slot_t                          next_slot,
    output logic                           out_valid,
    output slot_t                          out_slot,
    output logic                           out_active,
    output logic                           out_add,
    output logic                           out_restart,
    output logic                           out_last,
    output logic signed  [  PRODUCT_W-1:0] out_i          [NUM_TAPS],
    output logic signed  [  PRODUCT_W-1:0] out_q          [NUM_TAPS],
    output dump_event_t                    out_event
);

  localparam int WIPED_W = 11;
  localparam int DELAY = FETCH_LATENCY - 1;

  // Pre-chip record carried alongside the code lookup
  typedef struct packed {
    slot_t                       slot;
    logic                        active;
    logic                        accumulate;
    logic                        restart;
    logic                        last;
    logic                        epoch;
    gen_t                        gen;
    logic [ANTENNA_W-1:0]        antenna;
    sample_n_t                   sample_n;
    logic [MS_IDX_W-1:0]         ms_idx;
    logic [SEC_IDX_W-1:0]        sec_idx;
    logic                        early_next;
    logic                        late_previous;
    logic signed [WIPED_W-1:0]   prompt_i;
    logic signed [WIPED_W-1:0]   prompt_q;
    logic signed [WIPED_W-1:0]   subc_early_i;
    logic signed [WIPED_W-1:0]   subc_early_q;
    logic signed [WIPED_W-1:0]   subc_late_i;
    logic signed [WIPED_W-1:0]   subc_late_q;
    logic signed [PRODUCT_W-1:0] qmboc_i;
    logic signed [PRODUCT_W-1:0] qmboc_q;
  } pending_t;

  logic signed [4:0] lut_cos;
  logic signed [4:0] lut_sin;
  logic signed [WIPED_W-1:0] wiped_i;
  logic signed [WIPED_W-1:0] wiped_q;
  logic [CODE_FRAC_W-1:0] subc_phase;
  logic [CODE_FRAC_W+3:0] subc_times_12;
  // Only the top bit of each sum is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] subc_early_top;
  logic [7:0] subc_late_top;
  logic [8:0] code_early_top;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sc11;
  logic sc61;
  logic sc11_early;
  logic sc11_late;
  logic line_valid[DELAY+1];
  pending_t head;
  pending_t line[DELAY+1];
  pending_t aligned;
  logic boc11_sign;
  logic boc61_sign;
  logic signed [WIPED_W-1:0] boc_wiped_i;
  logic signed [WIPED_W-1:0] boc_wiped_q;

  // Weigh the BOC(6,1) and BOC(1,1) parts
  function automatic logic signed [PRODUCT_W-1:0] qmboc_i_of(
      input logic sign61, input logic sign11, input logic signed [WIPED_W-1:0] value_i,
      input logic signed [WIPED_W-1:0] value_q);
    return (sign61 ? -PRODUCT_W'(value_i) : PRODUCT_W'(value_i)) * PRODUCT_W'(QMBOC_WEIGHT_BOC61)
         + (sign11 ? -PRODUCT_W'(value_q) : PRODUCT_W'(value_q)) * PRODUCT_W'(QMBOC_WEIGHT_BOC11);
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] qmboc_q_of(
      input logic sign61, input logic sign11, input logic signed [WIPED_W-1:0] value_i,
      input logic signed [WIPED_W-1:0] value_q);
    return (sign61 ? -PRODUCT_W'(value_q) : PRODUCT_W'(value_q)) * PRODUCT_W'(QMBOC_WEIGHT_BOC61)
         - (sign11 ? -PRODUCT_W'(value_i) : PRODUCT_W'(value_i)) * PRODUCT_W'(QMBOC_WEIGHT_BOC11);
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] flip(input logic negate, input logic signed [PRODUCT_W-1:0] value);
    return negate ? -value : value;
  endfunction

  // Look up the carrier
  kg_lane_carrier_lut u_lut (
      .index    (in_carr_index),
      .cos_value(lut_cos),
      .sin_value(lut_sin)
  );

  // Wipe the carrier
  assign wiped_i        = WIPED_W'(in_sample.i * lut_cos) + WIPED_W'(in_sample.q * lut_sin);
  assign wiped_q        = WIPED_W'(in_sample.q * lut_cos) - WIPED_W'(in_sample.i * lut_sin);

  // Evaluate the subcarriers, 1 means -1
  assign subc_phase     = in_code_frac + in_subc_ofs;
  assign subc_times_12  = ((CODE_FRAC_W + 4)'(subc_phase) << 3) + ((CODE_FRAC_W + 4)'(subc_phase) << 2);
  assign subc_early_top = subc_phase[CODE_FRAC_W-1-:8] + in_subc_spacing;
  assign subc_late_top  = subc_phase[CODE_FRAC_W-1-:8] - in_subc_spacing;
  assign code_early_top = 9'(in_code_frac[CODE_FRAC_W-1-:8]) + 9'(in_code_spacing);
  assign sc11           = subc_phase[CODE_FRAC_W-1];
  assign sc61           = subc_times_12[CODE_FRAC_W];
  assign sc11_early     = subc_early_top[7];
  assign sc11_late      = subc_late_top[7];

  // Build the record
  always_comb begin
    head.slot = in_slot;
    head.active = in_active;
    head.accumulate = in_accumulate;
    head.restart = in_restart;
    head.last = 1'b0;
    head.epoch = 1'b0;
    head.gen = in_gen;
    head.antenna = in_antenna;
    head.sample_n = in_sample_n;
    head.ms_idx = in_ms_idx;
    head.sec_idx = in_sec_idx;
    head.early_next = code_early_top[8];
    head.late_previous = (in_code_frac[CODE_FRAC_W-1-:8] < in_code_spacing);
    head.prompt_i = sc11 ? -wiped_i : wiped_i;
    head.prompt_q = sc11 ? -wiped_q : wiped_q;
    head.subc_early_i = sc11_early ? -wiped_i : wiped_i;
    head.subc_early_q = sc11_early ? -wiped_q : wiped_q;
    head.subc_late_i = sc11_late ? -wiped_i : wiped_i;
    head.subc_late_q = sc11_late ? -wiped_q : wiped_q;
    // The QMBOC products are weighed one stage down, behind the subcarrier sums
    head.qmboc_i = '0;
    head.qmboc_q = '0;
  end

  // Delay the record to meet the chips; the dump flags join one cycle in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d <= DELAY; d++) line_valid[d] <= 1'b0;
    end else begin
      line_valid[0] <= in_valid;
      for (int d = 1; d <= DELAY; d++) line_valid[d] <= line_valid[d-1];
    end
  end

  always_ff @(posedge clk) begin
    line[0]     <= head;
    boc11_sign  <= sc11;
    boc61_sign  <= sc61;
    boc_wiped_i <= wiped_i;
    boc_wiped_q <= wiped_q;
    for (int d = 1; d <= DELAY; d++) begin
      line[d] <= line[d-1];
      if (d == 1) begin
        line[d].last    <= in_last;
        line[d].epoch   <= in_epoch;
        line[d].qmboc_i <= qmboc_i_of(boc61_sign, boc11_sign, boc_wiped_i, boc_wiped_q);
        line[d].qmboc_q <= qmboc_q_of(boc61_sign, boc11_sign, boc_wiped_i, boc_wiped_q);
      end
    end
  end

  always_comb begin
    aligned = line[DELAY];
    if (DELAY == 0) begin
      aligned.last    = in_last;
      aligned.epoch   = in_epoch;
      aligned.qmboc_i = qmboc_i_of(boc61_sign, boc11_sign, boc_wiped_i, boc_wiped_q);
      aligned.qmboc_q = qmboc_q_of(boc61_sign, boc11_sign, boc_wiped_i, boc_wiped_q);
    end
  end

  assign next_slot = aligned.slot;

  // Apply the chips
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= line_valid[DELAY];
  end

  logic chip_data;
  logic chip_prompt;
  logic chip_early;
  logic chip_late;

  assign chip_data   = data_chips[1];
  assign chip_prompt = pilot_chips[1];
  assign chip_early  = aligned.early_next ? pilot_chips[2] : pilot_chips[1];
  assign chip_late   = aligned.late_previous ? pilot_chips[0] : pilot_chips[1];

  always_ff @(posedge clk) begin
    out_slot            <= aligned.slot;
    out_active          <= aligned.active;
    out_add             <= aligned.accumulate && chip_valid && chips_ok;
    out_restart         <= aligned.restart;
    out_last            <= aligned.last;

    out_i[TAP_DATA_P]   <= flip(chip_data, PRODUCT_W'(aligned.prompt_i));
    out_q[TAP_DATA_P]   <= flip(chip_data, PRODUCT_W'(aligned.prompt_q));
    out_i[TAP_PILOT_P]  <= flip(chip_prompt, PRODUCT_W'(aligned.prompt_q));
    out_q[TAP_PILOT_P]  <= flip(!chip_prompt, PRODUCT_W'(aligned.prompt_i));
    out_i[TAP_PILOT_E]  <= flip(chip_early, PRODUCT_W'(aligned.prompt_q));
    out_q[TAP_PILOT_E]  <= flip(!chip_early, PRODUCT_W'(aligned.prompt_i));
    out_i[TAP_PILOT_L]  <= flip(chip_late, PRODUCT_W'(aligned.prompt_q));
    out_q[TAP_PILOT_L]  <= flip(!chip_late, PRODUCT_W'(aligned.prompt_i));
    out_i[TAP_PILOT_SE] <= flip(chip_prompt, PRODUCT_W'(aligned.subc_early_q));
    out_q[TAP_PILOT_SE] <= flip(!chip_prompt, PRODUCT_W'(aligned.subc_early_i));
    out_i[TAP_PILOT_SL] <= flip(chip_prompt, PRODUCT_W'(aligned.subc_late_q));
    out_q[TAP_PILOT_SL] <= flip(!chip_prompt, PRODUCT_W'(aligned.subc_late_i));
    for (int t = TAP_QMBOC_P; t < NUM_TAPS; t++) begin
      out_i[t] <= flip(chip_prompt, aligned.qmboc_i);
      out_q[t] <= flip(chip_prompt, aligned.qmboc_q);
    end

    out_event.lane     <= '0;
    out_event.slot     <= aligned.slot;
    out_event.gen      <= aligned.gen;
    out_event.sample   <= aligned.sample_n + 1'b1;
    out_event.epoch    <= aligned.epoch;
    out_event.ms_idx   <= aligned.ms_idx;
    out_event.sec_idx  <= aligned.sec_idx;
    out_event.sec_chip <= chip_valid && sec_chip;
    out_event.antenna  <= aligned.antenna;
  end

endmodule
