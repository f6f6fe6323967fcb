// Carrier-to-noise estimator in the log domain

module kg_loop_cn0
  import kg_pkg::*;
#(
    parameter  int MAG_W  = 34,
    localparam int STAT_W = 36
) (
    input  logic              clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Strobes are shared by every update module
    input  logic [      15:0] step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ MAG_W-1:0] magnitude,
    input  logic              seeded,
    input  logic              long_dump,
    input  logic [STAT_W-1:0] mean,
    input  logic [STAT_W-1:0] deviation,
    input  logic [STAT_W-1:0] previous,
    output logic [STAT_W-1:0] mean_next,
    output logic [STAT_W-1:0] deviation_next,
    output logic [STAT_W-1:0] mean_rescaled,
    output logic [STAT_W-1:0] deviation_rescaled,
    output logic [STAT_W-1:0] previous_rescaled,
    output logic [ CN0_W-1:0] cn0
);

  localparam int DIFF_W = STAT_W + 2;
  localparam int LOG_W = 16;
  localparam int SCALE_W = 12;
  localparam int PROD_W = LOG_W + SCALE_W + 2;
  localparam int WIDE_W = STAT_W + 4;
  localparam int FILTER_SHIFT = 4;
  localparam int SEED_SHIFT = 2;

  // 20 log10(2) * 256 / 1024 in 2^-10
  localparam logic signed [SCALE_W-1:0] DB_SCALE = 12'sd1541;

  // -10 log10(pi T / 2) in 1/256 dB for T = 1 ms and 10 ms
  localparam int OFFSET_SHORT = 7178;
  localparam int OFFSET_LONG = 4618;
  localparam int CN0_MAX = 65535;

  logic signed [DIFF_W-1:0] difference;
  logic signed [DIFF_W-1:0] step_difference;
  logic [WIDE_W-1:0] magnitude_times_ten;
  logic [DIFF_W-1:0] abs_difference;
  logic [LOG_W-1:0] log_mean_comb;
  logic [LOG_W-1:0] log_deviation_comb;
  logic [LOG_W-1:0] log_mean;
  logic [LOG_W-1:0] log_deviation;
  logic signed [PROD_W-1:0] log_product;
  logic signed [PROD_W-1:0] cn0_wide;
  logic [WIDE_W-1:0] mean_times_ten;
  logic [WIDE_W-1:0] deviation_triple;
  logic [WIDE_W-1:0] deviation_fraction;
  logic [WIDE_W-1:0] deviation_scaled;

  kg_loop_log2 #(
      .IN_W(STAT_W)
  ) u_log_mean (
      .value     (mean_next),
      .log2_value(log_mean_comb)
  );

  kg_loop_log2 #(
      .IN_W(STAT_W)
  ) u_log_deviation (
      .value     (deviation_next),
      .log2_value(log_deviation_comb)
  );

  assign cn0_wide = (log_product >>> 10) + PROD_W'(long_dump ? OFFSET_LONG : OFFSET_SHORT);

  // Scale by 10 for the switch to 10 ms dumps
  assign magnitude_times_ten = (WIDE_W'(magnitude) << 3) + (WIDE_W'(magnitude) << 1);
  assign mean_times_ten = (WIDE_W'(mean_next) << 3) + (WIDE_W'(mean_next) << 1);

  always_ff @(posedge clk) begin
    // Compare with the running mean and with the previous dump
    if (step[3]) begin
      difference      <= $signed(DIFF_W'(magnitude) - DIFF_W'(mean));
      step_difference <= $signed(DIFF_W'(magnitude) - DIFF_W'(previous));
    end

    // Update the mean
    if (step[4]) begin
      mean_next      <= seeded ? STAT_W'($signed({2'b00, mean}) + (difference >>> FILTER_SHIFT)) : STAT_W'(magnitude);
      abs_difference <= (step_difference < 0) ? DIFF_W'(-step_difference) : DIFF_W'(step_difference);
    end

    // Update the mean absolute deviation
    if (step[5]) begin
      deviation_next <= seeded ?
          STAT_W'($signed({2'b00, deviation}) + ($signed(abs_difference - DIFF_W'(deviation)) >>> FILTER_SHIFT)) :
          STAT_W'(magnitude >> SEED_SHIFT);
    end

    // Take logarithms
    if (step[6]) begin
      log_mean      <= log_mean_comb;
      log_deviation <= log_deviation_comb;
    end

    // Scale the deviation by 3.15625 over two steps, because the four-term sum and the limit miss the
    // clock in one
    if (step[6]) begin
      deviation_triple   <= (WIDE_W'(deviation_next) << 1) + WIDE_W'(deviation_next);
      deviation_fraction <= WIDE_W'(deviation_next >> 3) + WIDE_W'(deviation_next >> 5);
    end

    if (step[7]) begin
      deviation_scaled <= deviation_triple + deviation_fraction;
    end

    // Convert to decibels
    if (step[7]) begin
      log_product <= $signed({1'b0, log_mean} - {1'b0, log_deviation}) * DB_SCALE;
    end

    if (step[8]) begin
      if (cn0_wide < 0) begin
        cn0 <= '0;
      end else if (cn0_wide > PROD_W'(CN0_MAX)) begin
        cn0 <= CN0_W'(CN0_MAX);
      end else begin
        cn0 <= CN0_W'(cn0_wide);
      end
      mean_rescaled <= (mean_times_ten > WIDE_W'({STAT_W{1'b1}})) ? '1 : STAT_W'(mean_times_ten);
      deviation_rescaled <= (deviation_scaled > WIDE_W'({STAT_W{1'b1}})) ? '1 : STAT_W'(deviation_scaled);
      previous_rescaled <= (magnitude_times_ten > WIDE_W'({STAT_W{1'b1}})) ? '1 : STAT_W'(magnitude_times_ten);
    end
  end

endmodule
