// Search result to channel start

module kg_mgr_result
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           kg_stream_if.sink acq_results,
    input  handoff_cfg_t     handoff_cfg,
    output logic             event_valid,
    input  logic             event_ready,
    output mgr_event_t       event_data,
    output channel_t         lookup_channel,
    input  gen_t             lookup_gen,
    input  logic             lookup_searching,
    input  logic             free_any,
    input  channel_t         free_channel,
    output logic             search_done,
    output channel_t         search_channel,
    output logic             release_request,
    output logic             start_valid,
    input  logic             start_ready,
    output host_cmd_t        start_cmd,
    output logic             start_reacq,
    output logic             start_no_channel,
    output gen_t             start_gen
);

  // Samples per second over one fine bin, and the carrier rate of one bin scaled by 2^16
  localparam longint FS_OVER_BIN = longint'(SAMPLE_RATE_HZ) * 2 / 125;
  localparam longint BIN_RATE_LONG = ((64'd1 << 48) + FS_OVER_BIN / 2) / FS_OVER_BIN;
  localparam logic [31:0] BIN_RATE = 32'(BIN_RATE_LONG);
  localparam int PHASE_W = 47;
  localparam longint CODE_SPAN = longint'(PRIMARY_LEN) << 32;
  // The next result waits until this start is decided, so its free-channel pick sees this one taken
  localparam int HOLD_CYCLES = 8;

  typedef enum logic [2:0] {
    RESULT_IDLE,
    RESULT_PRODUCTS,
    RESULT_SUMS,
    RESULT_DECIDE,
    RESULT_OFFER,
    RESULT_HOLD
  } result_state_e;

  result_state_e state;
  // The noise mean reaches the host through the event, not through this copy
  /* verilator lint_off UNUSEDSIGNAL */
  acq_result_t result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] hold_count;

  // Arithmetic registers
  logic [39:0] frac_product;
  logic [31:0] rate_low_product;
  logic [31:0] rate_high_product;
  logic doppler_neg;
  logic [47:0] rate_magnitude;
  logic [PHASE_W-2:0] phase;
  logic signed [CARR_RATE_W-1:0] carr_rate;

  logic take;
  logic start_valid_next;
  logic reacq;
  logic stale;
  logic [DOPPLER_W-1:0] doppler_magnitude;
  logic [CODE_PHASE_W-1:0] code_phase;

  logic port_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) port_enable <= 1'b0;
    else port_enable <= 1'b1;
  end

  assign take = acq_results.valid && acq_results.ready;
  assign acq_results.ready = port_enable && (state == RESULT_IDLE) && event_ready;
  assign doppler_magnitude = result.peaks[0].doppler[DOPPLER_W-1] ? DOPPLER_W'(-result.peaks[0].doppler) :
      DOPPLER_W'(result.peaks[0].doppler);
  assign code_phase = result.peaks[0].code_phase;

  // Report every result to the host
  assign event_valid = take;

  always_comb begin
    event_data = '0;
    event_data.kind = MGR_EVENT_RESULT;
    event_data.channel = acq_results.data.job.channel;
    event_data.gen = acq_results.data.job.gen;
    event_data.result = acq_results.data;
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RESULT_IDLE;
      hold_count <= '0;
    end else begin
      case (state)
        RESULT_IDLE: if (take) state <= RESULT_PRODUCTS;
        RESULT_PRODUCTS: state <= RESULT_SUMS;
        RESULT_SUMS: state <= RESULT_DECIDE;
        RESULT_DECIDE: state <= start_valid_next ? RESULT_OFFER : RESULT_IDLE;
        RESULT_OFFER: begin
          if (start_ready) begin
            state <= RESULT_HOLD;
            hold_count <= '0;
          end
        end
        RESULT_HOLD: begin
          hold_count <= hold_count + 1'b1;
          if (hold_count == 4'(HOLD_CYCLES - 1)) state <= RESULT_IDLE;
        end
        default: state <= RESULT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) result <= acq_results.data;
  end

  // Partial products of the n0 fraction and the Doppler
  always_ff @(posedge clk) begin
    frac_product <= 40'(result.n0_frac) * 40'(CODE_RATE_NOMINAL);
    rate_low_product <= 32'(doppler_magnitude) * 32'(BIN_RATE[15:0]);
    rate_high_product <= 32'(doppler_magnitude) * 32'(BIN_RATE[31:16]);
    doppler_neg <= result.peaks[0].doppler[DOPPLER_W-1];
  end

  // Phase at n0 and the rate magnitude
  always_ff @(posedge clk) begin
    logic signed [PHASE_W-1:0] at_n0;
    logic [39:0] behind;
    behind = (frac_product + 40'd128) >> 8;
    // Take the middle of the cell, because cell q holds every phase from q up to q + 1 quarter chips
    at_n0  = $signed({1'b0, code_phase, 1'b1, 29'd0}) - $signed({7'd0, behind});
    if (at_n0 < 0) phase <= (PHASE_W - 1)'(at_n0 + PHASE_W'(CODE_SPAN));
    else phase <= (PHASE_W - 1)'(at_n0);
    rate_magnitude <= 48'(rate_low_product) + {rate_high_product, 16'd0};
  end

  // Round the rate to the nearest step
  always_comb begin
    logic [31:0] rounded;
    rounded   = 32'((rate_magnitude + 48'h8000) >> 16);
    carr_rate = doppler_neg ? -$signed(rounded) : $signed(rounded);
  end

  // Classify the result
  assign reacq = result.job.reacq;
  assign lookup_channel = result.job.channel;
  assign stale = reacq && (!lookup_searching || lookup_gen != result.job.gen);
  assign start_valid_next = result.job.handoff && result.pass && !stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_done <= 1'b0;
      release_request <= 1'b0;
    end else begin
      search_done <= (state == RESULT_DECIDE) && reacq && !stale;
      release_request <= (state == RESULT_DECIDE) && reacq && !stale && !result.pass;
    end
  end

  always_ff @(posedge clk) begin
    if (state == RESULT_DECIDE) begin
      search_channel <= result.job.channel;
      start_cmd <= '0;
      start_cmd.op <= HOST_CMD_START;
      start_cmd.channel <= (result.job.auto_assign && !reacq) ? free_channel : result.job.channel;
      start_cmd.antenna <= result.antenna;
      start_cmd.ref_sample <= result.n0;
      start_cmd.ref_chip <= phase[32+:CHIP_IDX_W];
      start_cmd.ref_code_frac <= phase[31:0];
      start_cmd.carr_rate <= carr_rate;
      start_cmd.data_code <= result.job.data_code;
      start_cmd.pilot_code <= result.job.pilot_code;
      start_cmd.sec_code <= result.job.sec_code;
      start_cmd.code_spacing <= handoff_cfg.code_spacing;
      start_cmd.subc_spacing <= handoff_cfg.subc_spacing;
      start_cmd.loop_cfg <= handoff_cfg.loop_cfg;
      if (reacq) start_cmd.loop_cfg.reacquire <= 1'b1;
      start_reacq <= reacq;
      start_no_channel <= result.job.auto_assign && !reacq && !free_any;
      start_gen <= result.job.gen;
    end
  end

  assign start_valid = (state == RESULT_OFFER);

endmodule
