// Sample front end

module kg_sample_front
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic              [NUM_ANTENNAS-1:0]             ant_clk,
    input  logic              [NUM_ANTENNAS-1:0]             ant_rst_n,
    input  raw_sample_t       [NUM_ANTENNAS-1:0]             ant_sample,
    output logic              [NUM_ANTENNAS-1:0][GAIN_W-1:0] ant_gain,
           kg_slot_if.source                                 slot,
           kg_raw_if.source                                  raw,
           kg_decim_if.source                                decim,
    input  fe_cfg_t           [NUM_ANTENNAS-1:0]             fe_cfg,
    output fe_status_t        [NUM_ANTENNAS-1:0]             fe_status,
    input  notch_cfg_t        [NUM_ANTENNAS-1:0]             notch_cfg,
    output notch_status_t     [NUM_ANTENNAS-1:0]             notch_status,
           kg_notch_if.source                                notch,
    output time_status_t                                     time_status,
    output logic                                             sample_error_event,
    output logic                                             realign_event
);

  localparam int FIFO_DEPTH = 8;
  localparam int LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int PHASE_W = $clog2(DECIMATION);
  localparam logic [CYCLE_IN_SLOT_W-1:0] CYCLE_MAX = '1;
  localparam int EVENTS = NUM_ANTENNAS * NOTCH_UNITS;
  localparam int EVENT_W = $bits(notch_event_t);

  logic                                                    take;
  logic          [      NUM_ANTENNAS-1:0]                  take_present;
  sample_n_t                                               take_n;
  logic          [                   1:0]                  mix_phase;
  logic          [           PHASE_W-1:0]                  decim_phase;
  logic                                                    take_realign;
  logic                                                    underrun_event;

  logic          [      NUM_ANTENNAS-1:0]                  fifo_flush;
  logic          [      NUM_ANTENNAS-1:0]                  fifo_busy;
  logic          [      NUM_ANTENNAS-1:0]                  fifo_peer_flush;
  logic          [      NUM_ANTENNAS-1:0][    LEVEL_W-1:0] fifo_level;
  logic          [      NUM_ANTENNAS-1:0]                  overflow_event;

  /* verilator lint_off UNUSEDSIGNAL */
  // The antennas run in lockstep, so antenna 0 alone paces the buses
  logic          [      NUM_ANTENNAS-1:0]                  blank_valid;
  logic          [      NUM_ANTENNAS-1:0]                  sample_valid;
  logic          [      NUM_ANTENNAS-1:0]                  decim_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [      NUM_ANTENNAS-1:0]                  notch_flag;
  logic          [      NUM_ANTENNAS-1:0][NOTCH_UNITS-1:0] notch_notching;
  logic          [      NUM_ANTENNAS-1:0][NOTCH_UNITS-1:0] notch_change;
  cplx_sample_t  [      NUM_ANTENNAS-1:0]                  sample;
  decim_sample_t [      NUM_ANTENNAS-1:0]                  decim_sample;

  logic          [      NUM_ANTENNAS-1:0]                  paired;
  logic          [      NUM_ANTENNAS-1:0][    COUNT_W-1:0] underrun_count;
  logic          [      NUM_ANTENNAS-1:0][    COUNT_W-1:0] realign_count;

  sample_n_t                                               held_n;
  logic                                                    held_realign;
  sample_n_t                                               blank_n;
  logic                                                    blank_realign;

  logic          [            EVENTS-1:0]                  event_pending;
  logic          [            EVENTS-1:0]                  event_notching;
  sample_n_t                                               event_n;
  logic          [            EVENTS-1:0]                  event_pick;
  notch_event_t                                            event_push;
  logic                                                    event_push_valid;
  logic                                                    event_push_ready;
  // The queue's level is not reported
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(EVENTS + 1)-1:0]                  event_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    slot_realign;
  logic                                                    running;

  kg_slot_timer #(
      .LEVEL_W(LEVEL_W)
  ) u_slot_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_busy      (fifo_busy),
      .fifo_peer_flush(fifo_peer_flush),
      .fifo_level     (fifo_level),
      .fifo_flush     (fifo_flush),
      .take           (take),
      .take_present   (take_present),
      .take_n         (take_n),
      .mix_phase      (mix_phase),
      .decim_phase    (decim_phase),
      .take_realign   (take_realign),
      .underrun_event (underrun_event),
      .paired         (paired),
      .underrun_count (underrun_count),
      .realign_count  (realign_count)
  );

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_antenna
    kg_frontend #(
        .FIFO_DEPTH(FIFO_DEPTH)
    ) u_frontend (
        .clk            (clk),
        .rst_n          (rst_n),
        .ant_clk        (ant_clk[antenna]),
        .ant_rst_n      (ant_rst_n[antenna]),
        .ant_sample     (ant_sample[antenna]),
        .fifo_flush     (fifo_flush[antenna]),
        .fifo_busy      (fifo_busy[antenna]),
        .fifo_peer_flush(fifo_peer_flush[antenna]),
        .fifo_level     (fifo_level[antenna]),
        .overflow_event (overflow_event[antenna]),
        .take           (take),
        .take_present   (take_present[antenna]),
        .mix_phase      (mix_phase),
        .decim_phase    (decim_phase),
        .raw_code       (raw.sample[antenna]),
        .sample_valid   (blank_valid[antenna]),
        .out_valid      (sample_valid[antenna]),
        .out_sample     (sample[antenna]),
        .notch_flag     (notch_flag[antenna]),
        .notch_notching (notch_notching[antenna]),
        .notch_change   (notch_change[antenna]),
        .decim_valid    (decim_valid[antenna]),
        .decim_sample   (decim_sample[antenna]),
        .cfg            (fe_cfg[antenna]),
        .notch_cfg      (notch_cfg[antenna]),
        .notch_status   (notch_status[antenna]),
        .gain           (ant_gain[antenna]),
        .overflow_count (fe_status[antenna].overflow_count),
        .blank_count    (fe_status[antenna].blank_count),
        .agc_high_count (fe_status[antenna].agc_high_count),
        .dc_i           (fe_status[antenna].dc_i),
        .dc_q           (fe_status[antenna].dc_q)
    );

    assign fe_status[antenna].underrun_count = underrun_count[antenna];
    assign fe_status[antenna].realign_count  = realign_count[antenna];
    assign fe_status[antenna].gain           = ant_gain[antenna];
    assign fe_status[antenna].paired         = antenna == 0 ? running : paired[antenna];
  end

  // Hold the slot's number until its sample is ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_n        <= '0;
      held_realign  <= 1'b0;
      blank_n       <= '0;
      blank_realign <= 1'b0;
    end else begin
      if (take) begin
        held_n       <= take_n;
        held_realign <= take_realign;
      end
      if (blank_valid[0]) begin
        blank_n       <= held_n;
        blank_realign <= held_realign;
      end
    end
  end

  // Drive the slot bus
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.slot_start <= 1'b0;
      slot.sample_n   <= '0;
      slot.sample     <= '0;
      slot.notch_flag <= '0;
      slot.cycle      <= CYCLE_MAX;
      slot_realign    <= 1'b0;
      running         <= 1'b0;
    end else begin
      slot.slot_start <= sample_valid[0];
      slot_realign    <= sample_valid[0] && blank_realign;
      if (sample_valid[0]) begin
        slot.sample_n   <= blank_n;
        slot.sample     <= sample;
        slot.notch_flag <= notch_flag;
        slot.cycle      <= '0;
      end else if (slot.cycle != CYCLE_MAX) begin
        slot.cycle <= slot.cycle + 1'b1;
      end
      if (fifo_busy[0]) running <= 1'b0;
      else if (sample_valid[0]) running <= 1'b1;
    end
  end

  assign raw.valid            = slot.slot_start;
  assign raw.sample_n         = slot.sample_n;
  assign decim.valid          = decim_valid[0];
  assign decim.sample         = decim_sample;
  assign decim.sample_n       = slot.sample_n;
  assign realign_event        = slot_realign;

  assign time_status.sample_n = slot.sample_n;
  assign time_status.running  = running;

  // Queue notch changes one by one, oldest first
  always_comb begin
    event_pick = '0;
    for (int index = EVENTS - 1; index >= 0; index--) begin
      if (event_pending[index]) event_pick = EVENTS'(1) << index;
    end
  end

  always_comb begin
    event_push = '0;
    for (int index = 0; index < EVENTS; index++) begin
      if (event_pick[index]) begin
        event_push.antenna  = ANTENNA_W'(index / NOTCH_UNITS);
        event_push.unit     = 1'(index % NOTCH_UNITS);
        event_push.notching = event_notching[index];
      end
    end
    event_push.sample_n = event_n;
  end

  assign event_push_valid = |event_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pending  <= '0;
      event_notching <= '0;
      event_n        <= '0;
      notch.drop     <= 1'b0;
    end else begin
      notch.drop <= event_push_valid && !event_push_ready;
      if (sample_valid[0]) begin
        event_pending  <= notch_change;
        event_notching <= notch_notching;
        event_n        <= blank_n;
      end else begin
        event_pending <= event_pending & ~event_pick;
      end
    end
  end

  kg_sync_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENTS)
  ) u_notch_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_push_valid),
      .push_ready(event_push_ready),
      .push_data (event_push),
      .pop_valid (notch.valid),
      .pop_ready (notch.ready),
      .pop_data  (notch.event_data),
      .level     (event_level)
  );

  // Raise the sample error interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) sample_error_event <= 1'b0;
    else sample_error_event <= |overflow_event || underrun_event;
  end

endmodule
