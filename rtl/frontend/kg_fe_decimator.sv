// Polyphase decimator and 2-bit quantizer

module kg_fe_decimator
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    localparam int PHASE_W = $clog2(DECIMATION)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  cplx_sample_t                in_sample,
    input  logic          [PHASE_W-1:0] in_phase,
    output logic                        out_valid,
    output decim_sample_t               out_sample
);

  localparam int TAPS_PER_PHASE = 6;
  localparam int COEFFICIENT_W = 10;
  localparam int PRODUCT_W = COEFFICIENT_W + SAMPLE_W;
  localparam int ACC_W = 20;
  localparam logic signed [ACC_W-1:0] THRESHOLD = DECIMATION == 10 ? ACC_W'(9216) : ACC_W'(1312);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  logic signed [TAPS_PER_PHASE-1:0][COEFFICIENT_W-1:0] taps;
  product_t product_i[TAPS_PER_PHASE];
  product_t product_q[TAPS_PER_PHASE];
  acc_t acc_i[TAPS_PER_PHASE];
  acc_t acc_q[TAPS_PER_PHASE];
  acc_t sum_i[TAPS_PER_PHASE];
  acc_t sum_q[TAPS_PER_PHASE];
  acc_t result_i;
  acc_t result_q;
  logic product_valid;
  logic product_last;
  logic result_valid;

  function automatic logic signed [DECIM_SAMPLE_W-1:0] quantize(input acc_t value);
    if (value >= THRESHOLD) return 2'sd1;
    if (value >= 0) return 2'sd0;
    if (value >= -THRESHOLD) return -2'sd1;
    return -2'sd2;
  endfunction

  kg_fe_decim_taps #(
      .TAPS_PER_PHASE(TAPS_PER_PHASE),
      .COEFFICIENT_W (COEFFICIENT_W)
  ) u_taps (
      .phase(in_phase),
      .taps (taps)
  );

  // Multiply by this phase's taps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_last  <= 1'b0;
    end else begin
      product_valid <= in_valid;
      product_last  <= in_phase == PHASE_W'(DECIMATION - 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < TAPS_PER_PHASE; lane++) begin
      product_i[lane] <= $signed(taps[lane]) * in_sample.i;
      product_q[lane] <= $signed(taps[lane]) * in_sample.q;
    end
  end

  // Accumulate and shift at the block end
  always_comb begin
    for (int lane = 0; lane < TAPS_PER_PHASE; lane++) begin
      sum_i[lane] = acc_i[lane] + ACC_W'(product_i[lane]);
      sum_q[lane] = acc_q[lane] + ACC_W'(product_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_i        <= '{default: '0};
      acc_q        <= '{default: '0};
      result_i     <= '0;
      result_q     <= '0;
      result_valid <= 1'b0;
    end else begin
      result_valid <= product_valid && product_last;
      if (product_valid) begin
        if (product_last) begin
          result_i <= sum_i[0];
          result_q <= sum_q[0];
          for (int lane = 0; lane < TAPS_PER_PHASE - 1; lane++) begin
            acc_i[lane] <= sum_i[lane+1];
            acc_q[lane] <= sum_q[lane+1];
          end
          acc_i[TAPS_PER_PHASE-1] <= '0;
          acc_q[TAPS_PER_PHASE-1] <= '0;
        end else begin
          acc_i <= sum_i;
          acc_q <= sum_q;
        end
      end
    end
  end

  // Quantize to two bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_sample <= '0;
    end else begin
      out_valid <= result_valid;
      if (result_valid) begin
        out_sample.i <= quantize(result_i);
        out_sample.q <= quantize(result_q);
      end
    end
  end

endmodule
