// Notch engage and disengage

module kg_fe_notch_engage
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                arrive,
    input  notch_mode_e                         cfg_mode,
    input  logic        [NOTCH_THRESHOLD_W-1:0] cfg_on_threshold,
    input  logic        [NOTCH_THRESHOLD_W-1:0] cfg_off_threshold,
    input  logic        [     NOTCH_HOLD_W-1:0] cfg_hold,
    input  logic                                magnitude_valid,
    input  logic        [      NOTCH_MAG_W-1:0] magnitude,
    output logic                                notching_next,
    output logic                                notching,
    output logic                                changed,
    output logic                                engaged,
    output logic        [     NOTCH_HOLD_W-1:0] run,
    output logic        [          COUNT_W-1:0] engage_count
);

  notch_mode_e                         mode;
  logic        [NOTCH_THRESHOLD_W-1:0] on_threshold;
  logic        [NOTCH_THRESHOLD_W-1:0] off_threshold;
  logic        [     NOTCH_HOLD_W-1:0] hold;
  logic                                meets;
  logic        [     NOTCH_HOLD_W-1:0] run_length;

  assign notching_next = cfg_mode == NOTCH_FORCED || cfg_mode == NOTCH_FIXED || (cfg_mode == NOTCH_AUTO && engaged);

  // Keep the settings of the sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notching      <= 1'b0;
      changed       <= 1'b0;
      mode          <= NOTCH_OFF;
      on_threshold  <= '0;
      off_threshold <= '0;
      hold          <= '0;
      engage_count  <= '0;
    end else if (arrive) begin
      notching      <= notching_next;
      changed       <= notching_next != notching;
      mode          <= cfg_mode;
      on_threshold  <= cfg_on_threshold;
      off_threshold <= cfg_off_threshold;
      hold          <= cfg_hold;
      if (notching_next && !notching && engage_count != '1) engage_count <= engage_count + 1'b1;
    end
  end

  // Count the run towards a change
  assign meets = engaged ? magnitude < NOTCH_MAG_W'(off_threshold) : magnitude > NOTCH_MAG_W'(on_threshold);
  assign run_length = hold == '0 ? NOTCH_HOLD_W'(1) : hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engaged <= 1'b0;
      run     <= '0;
    end else if (magnitude_valid) begin
      if (mode != NOTCH_AUTO || !meets) begin
        if (mode != NOTCH_AUTO) engaged <= 1'b0;
        run <= '0;
      end else if (run + 1'b1 >= run_length) begin
        engaged <= !engaged;
        run     <= '0;
      end else begin
        run <= run + 1'b1;
      end
    end
  end

endmodule
