// Reacquisition search job

module kg_mgr_reacq_job
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  channel_t                          in_channel,
    input  gen_t                              in_gen,
    input  logic                              in_phase_ok,
    input  logic            [ CHIP_IDX_W-1:0] in_chip,
    input  logic            [            1:0] in_quarter,
    input  logic signed     [CARR_RATE_W-1:0] in_carr_rate,
    input  logic            [  ANTENNA_W-1:0] in_antenna,
    input  primary_code_t                     in_pilot_code,
    input  primary_code_t                     in_data_code,
    input  secondary_code_t                   in_sec_code,
    input  logic                              in_reuse,
    input  sample_n_t                         in_window,
    // The retry count is kept with the channel state
    /* verilator lint_off UNUSEDSIGNAL */
    input  reacq_cfg_t                        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              out_valid,
    input  logic                              out_ready,
    output acq_job_t                          out_job,
    output logic                              out_reuse,
    output sample_n_t                         out_window
);

  // Samples per second over one fine bin, exact for both sample rates
  localparam logic [31:0] FS_OVER_BIN = 32'(longint'(SAMPLE_RATE_HZ) * 2 / 125);
  localparam int HYP_SHIFT = $clog2(NUM_HYPOTHESES);
  localparam int BLOCK_MARGIN = 1;
  localparam bit SEARCH_ALL = (ACQ_BLOCKS <= 2 * BLOCK_MARGIN + 1);

  logic [2:0] stage_valid;
  logic holding;
  logic [31:0] rate_magnitude_0;
  logic rate_neg_0;
  logic [47:0] low_product;
  logic [47:0] high_product;
  logic rate_neg_1;
  logic [ACQ_BLOCK_W-1:0] block_1;
  acq_job_t job_1;
  acq_job_t job_2;
  logic phase_ok_1;
  logic reuse_1;
  logic reuse_2;
  sample_n_t window_1;
  sample_n_t window_2;

  // Capture the request and split the rate into magnitude and sign
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rate_neg_0 <= in_carr_rate[CARR_RATE_W-1];
      rate_magnitude_0 <= in_carr_rate[CARR_RATE_W-1] ? 32'(-in_carr_rate) : 32'(in_carr_rate);
      job_1 <= '0;
      job_1.tag <= ACQ_TAG_W'(in_channel);
      job_1.antenna <= in_antenna;
      job_1.pilot_code <= in_pilot_code;
      job_1.data_code <= in_data_code;
      job_1.sec_code <= in_sec_code;
      job_1.coarse_bins <= cfg.coarse_bins;
      job_1.noncoh_count <= cfg.noncoh_count;
      job_1.power_shift <= cfg.power_shift;
      job_1.t1 <= cfg.t1;
      job_1.t2 <= cfg.t2;
      job_1.new_snapshot <= !in_reuse;
      job_1.handoff <= 1'b1;
      job_1.channel <= in_channel;
      job_1.reacq <= 1'b1;
      job_1.gen <= in_gen;
      block_1 <= ACQ_BLOCK_W'({in_chip, in_quarter} >> HYP_SHIFT);
      phase_ok_1 <= in_phase_ok;
      reuse_1 <= in_reuse;
      window_1 <= in_window;
    end
  end

  // Multiply the rate by the samples per second over one bin
  always_ff @(posedge clk) begin
    low_product  <= 48'(rate_magnitude_0[15:0]) * 48'(FS_OVER_BIN);
    high_product <= 48'(rate_magnitude_0[31:16]) * 48'(FS_OVER_BIN);
    rate_neg_1   <= rate_neg_0;
  end

  // Round to the nearest bin and place the code blocks around the prediction
  always_ff @(posedge clk) begin
    logic [63:0] product;
    logic [DOPPLER_W-1:0] bin_count;
    logic [ACQ_BLOCK_W-1:0] first;
    logic [ACQ_BLOCK_W-1:0] last;
    product   = 64'(low_product) + {high_product, 16'd0} + 64'h8000_0000;
    bin_count = DOPPLER_W'(product >> 32);
    if (block_1 >= ACQ_BLOCK_W'(BLOCK_MARGIN)) first = block_1 - ACQ_BLOCK_W'(BLOCK_MARGIN);
    else first = block_1 + ACQ_BLOCK_W'(ACQ_BLOCKS - BLOCK_MARGIN);
    if (block_1 + ACQ_BLOCK_W'(BLOCK_MARGIN) < ACQ_BLOCK_W'(ACQ_BLOCKS)) last = block_1 + ACQ_BLOCK_W'(BLOCK_MARGIN);
    else last = block_1 + ACQ_BLOCK_W'(BLOCK_MARGIN) - ACQ_BLOCK_W'(ACQ_BLOCKS);
    if (stage_valid[1]) begin
      job_2 <= job_1;
      reuse_2 <= reuse_1;
      window_2 <= window_1;
      job_2.centre_doppler <= rate_neg_1 ? -$signed(bin_count) : $signed(bin_count);
      if (SEARCH_ALL || !phase_ok_1) begin
        job_2.first_block <= '0;
        job_2.last_block  <= ACQ_BLOCK_W'(ACQ_BLOCKS - 1);
      end else begin
        job_2.first_block <= ACQ_BLOCK_W'(first);
        job_2.last_block  <= ACQ_BLOCK_W'(last);
      end
    end
  end

  // Hold the job until the queue takes it
  always_ff @(posedge clk) begin
    if (!rst_n) holding <= 1'b0;
    else if (stage_valid[2]) holding <= 1'b1;
    else if (out_ready) holding <= 1'b0;
  end

  assign out_valid = holding;
  assign out_job = job_2;
  assign out_reuse = reuse_2;
  assign out_window = window_2;

endmodule
