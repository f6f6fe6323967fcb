// Sample front end of one antenna

module kg_frontend
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int FIFO_DEPTH = 8,
    localparam int LEVEL_W    = $clog2(FIFO_DEPTH) + 1,
    localparam int PHASE_W    = $clog2(DECIMATION)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ant_clk,
    input  logic                            ant_rst_n,
    input  raw_sample_t                     ant_sample,
    input  logic                            fifo_flush,
    output logic                            fifo_busy,
    output logic                            fifo_peer_flush,
    output logic          [    LEVEL_W-1:0] fifo_level,
    output logic                            overflow_event,
    input  logic                            take,
    input  logic                            take_present,
    input  logic          [            1:0] mix_phase,
    input  logic          [    PHASE_W-1:0] decim_phase,
    output raw_sample_t                     raw_code,
    output logic                            sample_valid,
    output logic                            out_valid,
    output cplx_sample_t                    out_sample,
    output logic                            notch_flag,
    output logic          [NOTCH_UNITS-1:0] notch_notching,
    output logic          [NOTCH_UNITS-1:0] notch_change,
    output logic                            decim_valid,
    output decim_sample_t                   decim_sample,
    input  fe_cfg_t                         cfg,
    input  notch_cfg_t                      notch_cfg,
    output notch_status_t                   notch_status,
    output logic          [     GAIN_W-1:0] gain,
    output logic          [    COUNT_W-1:0] overflow_count,
    output logic          [           31:0] blank_count,
    output logic          [           31:0] agc_high_count,
    output logic signed   [           15:0] dc_i,
    output logic signed   [           15:0] dc_q
);

  typedef logic [SAMPLE_W:0] magnitude_t;

  raw_sample_t                 fifo_data;
  logic                        fifo_pop;

  logic                        code_valid;
  logic                        code_present;
  raw_sample_t                 taken_code;
  // Only the lite build mixes
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [         1:0] code_mix_phase;
  logic         [         1:0] decoded_mix_phase;
  logic         [         1:0] level_mix_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ PHASE_W-1:0] code_decim_phase;

  cplx_sample_t                decoded;
  logic                        decoded_valid;
  logic                        decoded_present;
  cplx_sample_t                decoded_sample;
  logic         [ PHASE_W-1:0] decoded_decim_phase;

  logic                        level_valid;
  logic                        level_present;
  // The lite DC removal runs on the I rail alone
  /* verilator lint_off UNUSEDSIGNAL */
  cplx_sample_t                dc_sample;
  /* verilator lint_on UNUSEDSIGNAL */
  cplx_sample_t                level_sample;
  logic         [ PHASE_W-1:0] level_decim_phase;
  raw_sample_t                 blank_code;
  logic                        blank_held;
  cplx_sample_t                blank_sample;

  magnitude_t                  magnitude_i;
  magnitude_t                  magnitude_q;
  magnitude_t                  blank_limit;
  logic                        blank_hit;
  logic         [ PHASE_W-1:0] sample_decim_phase;

  logic                        slot_started;
  logic                        blank_started;
  logic                        blank_enable;
  logic         [SAMPLE_W-1:0] blank_threshold;

  function automatic magnitude_t magnitude(input logic signed [SAMPLE_W-1:0] value);
    return value < 0 ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  // Survey code c stands for the level 2c + 1
  function automatic logic signed [SAMPLE_W-1:0] odd_level(input logic [3:0] code);
    return (SAMPLE_W'($signed(code)) <<< 1) + SAMPLE_W'(1);
  endfunction

  // Lite code is sign and magnitude
  function automatic logic signed [SAMPLE_W-1:0] real_value(input logic [1:0] code);
    logic signed [SAMPLE_W-1:0] value;
    value = code[0] ? SAMPLE_W'(3) : SAMPLE_W'(1);
    return code[1] ? -value : value;
  endfunction

  // Allow a quarter of a sample period of jitter on either side of the locked ratio
  kg_async_fifo #(
      .WIDTH       (RAW_SAMPLE_W),
      .DEPTH       (FIFO_DEPTH),
      .RD_EDGES_MIN(CYCLES_PER_SAMPLE - CYCLES_PER_SAMPLE / 4),
      .RD_EDGES_MAX(CYCLES_PER_SAMPLE + CYCLES_PER_SAMPLE / 4)
  ) u_fifo (
      .wr_clk       (ant_clk),
      .wr_rst_n     (ant_rst_n),
      .wr_valid     (1'b1),
      .wr_data      (ant_sample),
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_flush     (fifo_flush),
      .rd_pop       (fifo_pop),
      .rd_data      (fifo_data),
      .rd_level     (fifo_level),
      .rd_busy      (fifo_busy),
      .rd_peer_flush(fifo_peer_flush),
      .rd_overflow  (overflow_event)
  );

  assign fifo_pop = take && take_present;

  // Capture the FIFO output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_valid       <= 1'b0;
      code_present     <= 1'b0;
      code_mix_phase   <= '0;
      code_decim_phase <= '0;
      taken_code       <= '0;
    end else begin
      code_valid <= take;
      if (take) begin
        code_present     <= take_present;
        code_mix_phase   <= mix_phase;
        code_decim_phase <= decim_phase;
        taken_code       <= take_present ? fifo_data : '0;
      end
    end
  end

  // Decode, the lite real IF onto the I rail
  if (REAL_IF_INPUT) begin : g_real
    always_comb decoded = '{i: real_value(taken_code[1:0]), q: '0};
  end else begin : g_decode
    always_comb decoded = '{i: odd_level(taken_code[7:4]), q: odd_level(taken_code[3:0])};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_valid       <= 1'b0;
      decoded_present     <= 1'b0;
      decoded_sample      <= '0;
      decoded_mix_phase   <= '0;
      decoded_decim_phase <= '0;
    end else begin
      decoded_valid <= code_valid;
      if (code_valid) begin
        decoded_present     <= code_present;
        decoded_mix_phase   <= code_mix_phase;
        decoded_decim_phase <= code_decim_phase;
        decoded_sample      <= code_present ? decoded : '0;
      end
    end
  end

  kg_fe_dc_remove u_dc_remove (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (decoded_valid),
      .in_present (decoded_present),
      .in_sample  (decoded_sample),
      .enable     (cfg.dc_enable),
      .shift      (cfg.dc_shift),
      .out_valid  (level_valid),
      .out_present(level_present),
      .out_sample (dc_sample),
      .estimate_i (dc_i),
      .estimate_q (dc_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_mix_phase   <= '0;
      level_decim_phase <= '0;
    end else if (decoded_valid) begin
      level_mix_phase   <= decoded_mix_phase;
      level_decim_phase <= decoded_decim_phase;
    end
  end

  // Mix the lite IF down from fs/4 after DC removal
  if (REAL_IF_INPUT) begin : g_mix
    always_comb begin
      case (level_mix_phase)
        2'd0: level_sample = '{i: dc_sample.i, q: '0};
        2'd1: level_sample = '{i: '0, q: -dc_sample.i};
        2'd2: level_sample = '{i: -dc_sample.i, q: '0};
        default: level_sample = '{i: '0, q: dc_sample.i};
      endcase
    end
  end else begin : g_baseband
    assign level_sample = dc_sample;
  end

  // AGC sees the sample before blanking
  kg_fe_agc u_agc (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (level_valid && level_present),
      .in_sample     (level_sample),
      .enable        (cfg.agc_enable),
      .window_log2   (cfg.agc_window_log2),
      .level         (cfg.agc_level),
      .target        (cfg.agc_target),
      .override      (cfg.gain_override),
      .override_value(cfg.gain_value),
      .gain          (gain),
      .high_count    (agc_high_count)
  );

  // Take the blanking settings at each slot start, for the next sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_started    <= 1'b0;
      blank_started   <= 1'b0;
      blank_enable    <= 1'b0;
      blank_threshold <= '0;
    end else begin
      slot_started <= out_valid;
      if (slot_started) blank_started <= 1'b1;
      if (slot_started || !blank_started) begin
        blank_enable    <= cfg.blank_enable;
        blank_threshold <= cfg.blank_threshold;
      end
    end
  end

  // Blank strong pulses
  assign magnitude_i = magnitude(level_sample.i);
  assign magnitude_q = magnitude(level_sample.q);
  assign blank_limit = magnitude_t'(blank_threshold);
  assign blank_hit   = blank_enable && level_present && (magnitude_i > blank_limit || magnitude_q > blank_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      blank_held   <= 1'b0;
      blank_sample <= '0;
      blank_count  <= '0;
    end else begin
      sample_valid <= level_valid;
      if (level_valid) begin
        blank_held   <= blank_hit || !level_present;
        blank_sample <= blank_hit ? '0 : level_sample;
      end
      if (level_valid && blank_hit && blank_count != '1) blank_count <= blank_count + 32'd1;
    end
  end

  // Hold the sideband until the sample leaves the notch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_decim_phase <= '0;
      blank_code         <= '0;
      raw_code           <= '0;
    end else begin
      if (level_valid) sample_decim_phase <= level_decim_phase;
      if (level_valid) blank_code <= taken_code;
      if (out_valid) raw_code <= blank_code;
    end
  end

  kg_fe_notch u_notch (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (sample_valid),
      .in_held      (blank_held),
      .in_sample    (blank_sample),
      .take_settings(slot_started || !blank_started),
      .cfg          (notch_cfg),
      .out_valid    (out_valid),
      .out_sample   (out_sample),
      .out_flag     (notch_flag),
      .out_notching (notch_notching),
      .out_change   (notch_change),
      .status       (notch_status)
  );

  kg_fe_decimator u_decimator (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (out_valid),
      .in_sample (out_sample),
      .in_phase  (sample_decim_phase),
      .out_valid (decim_valid),
      .out_sample(decim_sample)
  );

  // Count overflows
  always_ff @(posedge clk) begin
    if (!rst_n) overflow_count <= '0;
    else if (overflow_event && overflow_count != '1) overflow_count <= overflow_count + 1'b1;
  end

endmodule
