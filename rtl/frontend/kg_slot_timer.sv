// Slot timer and antenna pairing

module kg_slot_timer
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int LEVEL_W = 4,
    localparam int PHASE_W = $clog2(DECIMATION)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic      [NUM_ANTENNAS-1:0]              fifo_busy,
    input  logic      [NUM_ANTENNAS-1:0]              fifo_peer_flush,
    input  logic      [NUM_ANTENNAS-1:0][LEVEL_W-1:0] fifo_level,
    output logic      [NUM_ANTENNAS-1:0]              fifo_flush,
    output logic                                      take,
    output logic      [NUM_ANTENNAS-1:0]              take_present,
    output sample_n_t                                 take_n,
    output logic      [             1:0]              mix_phase,
    output logic      [     PHASE_W-1:0]              decim_phase,
    output logic                                      take_realign,
    output logic                                      underrun_event,
    output logic      [NUM_ANTENNAS-1:0]              paired,
    output logic      [NUM_ANTENNAS-1:0][COUNT_W-1:0] underrun_count,
    output logic      [NUM_ANTENNAS-1:0][COUNT_W-1:0] realign_count
);

  localparam int GAP_W = $clog2(CYCLES_PER_SAMPLE + 1);

  logic [  GAP_W-1:0] spacing;
  logic               lead_realign;
  logic               lead_pending;
  logic               lead_started;
  logic [COUNT_W-1:0] lead_realigns;

  // Start a slot on antenna 0
  assign take = !fifo_busy[0] && fifo_level[0] != '0 && spacing == GAP_W'(CYCLES_PER_SAMPLE);
  assign lead_realign = take && lead_pending;
  assign mix_phase = take_n[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing     <= GAP_W'(CYCLES_PER_SAMPLE);
      take_n      <= '0;
      decim_phase <= '0;
    end else if (take) begin
      spacing     <= GAP_W'(1);
      take_n      <= take_n + 1'b1;
      decim_phase <= decim_phase == PHASE_W'(DECIMATION - 1) ? '0 : decim_phase + 1'b1;
    end else if (spacing != GAP_W'(CYCLES_PER_SAMPLE)) begin
      spacing <= spacing + 1'b1;
    end
  end

  // Track antenna 0 restarts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_pending  <= 1'b0;
      lead_started  <= 1'b0;
      lead_realigns <= '0;
    end else begin
      if (take) lead_started <= 1'b1;
      if (fifo_peer_flush[0] && lead_started) lead_pending <= 1'b1;
      else if (take) lead_pending <= 1'b0;
      if (lead_realign && lead_realigns != '1) lead_realigns <= lead_realigns + 1'b1;
    end
  end

  if (NUM_ANTENNAS > 1) begin : g_pairing
    logic               pair_now;
    logic               pending;
    logic               partner_paired;
    logic               partner_started;
    logic [COUNT_W-1:0] partner_underruns;
    logic [COUNT_W-1:0] partner_realigns;

    // Hold antenna 1 flushed while antenna 0 restarts
    assign fifo_flush     = {fifo_busy[0], 1'b0};

    assign pair_now       = take && !fifo_busy[1] && !partner_paired && fifo_level[1] >= LEVEL_W'(2);
    assign take_present   = {pair_now || (take && !fifo_busy[1] && partner_paired && fifo_level[1] != '0), take};
    assign underrun_event = take && !fifo_busy[1] && partner_paired && fifo_level[1] == '0;
    assign take_realign   = lead_realign || (pair_now && pending);
    assign paired         = {partner_paired, 1'b0};
    assign underrun_count = {partner_underruns, COUNT_W'(0)};
    assign realign_count  = {partner_realigns, lead_realigns};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        partner_paired    <= 1'b0;
        partner_started   <= 1'b0;
        pending           <= 1'b0;
        partner_underruns <= '0;
        partner_realigns  <= '0;
      end else begin
        if (fifo_busy[1]) partner_paired <= 1'b0;
        else if (pair_now) partner_paired <= 1'b1;

        if (pair_now) partner_started <= 1'b1;
        if ((fifo_peer_flush[0] || fifo_peer_flush[1]) && partner_started) pending <= 1'b1;
        else if (pair_now) pending <= 1'b0;

        if (pair_now && pending && partner_realigns != '1) partner_realigns <= partner_realigns + 1'b1;
        if (underrun_event && partner_underruns != '1) partner_underruns <= partner_underruns + 1'b1;
      end
    end
  end else begin : g_single
    assign fifo_flush     = 1'b0;
    assign take_present   = take;
    assign take_realign   = lead_realign;
    assign underrun_event = 1'b0;
    assign paired         = 1'b0;
    assign underrun_count = '0;
    assign realign_count  = lead_realigns;
  end

endmodule
