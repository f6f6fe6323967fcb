// Chip buffers of one pointer for all slots

module kg_code_fetch_stream
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  int N            = PRIMARY_N,
    parameter  int BUFFER_BITS  = 96,
    parameter  int REFILL_LEVEL = 64,
    parameter  int MIN_HELD     = 4,
    localparam int NUM_SLOTS    = CHANNELS_PER_LANE,
    localparam int PTR_W        = $clog2(N),
    localparam int PORT_PTR_W   = 14,
    localparam int HELD_W       = 8,
    localparam int COUNT_W      = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // restart at a new pointer
    /* verilator lint_off UNUSEDSIGNAL */
    // Pointer ports are 14 bits for every store, so the secondary streams leave the top bits unused.
    input  logic                          restart_valid,
    input  slot_t                         restart_slot,
    input  logic        [ PORT_PTR_W-1:0] restart_fptr,
    input  logic                          restart_rptr_valid,
    input  logic        [ PORT_PTR_W-1:0] restart_rptr,
    // step by one chip
    input  logic        [  NUM_SLOTS-1:0] shift_hot,
    // refill landing
    input  logic        [  NUM_SLOTS-1:0] append_hot,
    input  logic        [CODE_WORD_W-1:0] append_bits,
    input  logic        [    COUNT_W-1:0] append_count,
    // refill issue
    input  logic                          select_valid,
    input  slot_t                         select_slot,
    input  logic                          issue_valid,
    input  slot_t                         issue_slot,
    input  logic        [ PORT_PTR_W-1:0] issue_fptr,
    /* verilator lint_on UNUSEDSIGNAL */
    // lookup read
    input  slot_t                         look_slot,
    output logic        [            3:0] look_window,
    output logic signed [     HELD_W-1:0] look_held,
    output logic        [ PORT_PTR_W-1:0] look_rptr,
    // issue read
    input  slot_t                         read_slot,
    output logic        [ PORT_PTR_W-1:0] read_fptr,
    output logic        [ PORT_PTR_W-1:0] read_rptr,
    output logic signed [     HELD_W-1:0] read_held,
    // status per slot
    output logic        [  NUM_SLOTS-1:0] low,
    output logic        [  NUM_SLOTS-1:0] starved,
    output logic        [  NUM_SLOTS-1:0] pending
);

  localparam int SHIFT_W = 7;
  localparam logic signed [HELD_W-1:0] LOW_LEVEL = HELD_W'(REFILL_LEVEL);
  localparam logic signed [HELD_W-1:0] STARVED_LEVEL = HELD_W'(MIN_HELD);
  localparam logic signed [HELD_W-1:0] ONE = HELD_W'(1);

  logic [BUFFER_BITS-1:0] buffer[NUM_SLOTS];
  logic signed [HELD_W-1:0] held[NUM_SLOTS];
  logic [PTR_W-1:0] fetch_ptr[NUM_SLOTS];
  logic [PTR_W-1:0] reload_ptr[NUM_SLOTS];

  logic merged;
  logic [BUFFER_BITS-1:0] landing_buffer;
  logic signed [HELD_W-1:0] landing_held;
  logic [BUFFER_BITS-1:0] base_buffer;
  logic signed [HELD_W-1:0] base_held;
  logic [SHIFT_W-1:0] place;
  logic [SHIFT_W-1:0] drop;
  logic [BUFFER_BITS-1:0] append_buffer;
  logic signed [HELD_W-1:0] append_held;

  // Read the landing slot
  always_comb begin
    landing_buffer = '0;
    landing_held   = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      landing_buffer |= append_hot[slot] ? buffer[slot] : '0;
      landing_held |= append_hot[slot] ? held[slot] : '0;
    end
  end

  // Step and refill of one slot may meet in one cycle
  assign merged      = |(append_hot & shift_hot);
  assign base_buffer = merged ? landing_buffer >> 1 : landing_buffer;
  assign base_held   = merged ? landing_held - ONE : landing_held;

  // Place new bits after the held ones, or drop those already passed
  assign place       = SHIFT_W'(base_held);
  assign drop        = SHIFT_W'(-base_held);

  always_comb begin
    if (base_held >= 0) begin
      append_buffer = base_buffer | (BUFFER_BITS'(append_bits) << place);
    end else begin
      append_buffer = BUFFER_BITS'(append_bits >> drop);
    end
  end

  assign append_held = base_held + $signed({2'b00, append_count});

  // Update slots, later writes taking priority
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (shift_hot[slot]) buffer[slot] <= buffer[slot] >> 1;
      if (append_hot[slot]) buffer[slot] <= append_buffer;
    end
    if (issue_valid) fetch_ptr[issue_slot] <= PTR_W'(issue_fptr);
    if (restart_valid) begin
      buffer[restart_slot]    <= '0;
      fetch_ptr[restart_slot] <= PTR_W'(restart_fptr);
      if (restart_rptr_valid) reload_ptr[restart_slot] <= PTR_W'(restart_rptr);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        held[slot]    <= '0;
        pending[slot] <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (shift_hot[slot]) held[slot] <= held[slot] - ONE;
      end
      if (select_valid) pending[select_slot] <= 1'b1;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (append_hot[slot]) begin
          held[slot]    <= append_held;
          pending[slot] <= 1'b0;
        end
      end
      if (restart_valid) begin
        held[restart_slot]    <= '0;
        pending[restart_slot] <= 1'b0;
      end
    end
  end

  // Status
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      low[slot]     = held[slot] <= LOW_LEVEL;
      starved[slot] = held[slot] < STARVED_LEVEL;
    end
  end

  // Read ports
  assign look_window = buffer[look_slot][3:0];
  assign look_held   = held[look_slot];
  assign look_rptr   = PORT_PTR_W'(reload_ptr[look_slot]);
  assign read_fptr   = PORT_PTR_W'(fetch_ptr[read_slot]);
  assign read_rptr   = PORT_PTR_W'(reload_ptr[read_slot]);
  assign read_held   = held[read_slot];

endmodule
