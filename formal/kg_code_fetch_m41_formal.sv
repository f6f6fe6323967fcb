// Code fetch stream mutant miter

module kg_code_fetch_m41_formal
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    localparam int NUM_SLOTS  = CHANNELS_PER_LANE,
    localparam int PORT_PTR_W = 14,
    localparam int HELD_W     = 8,
    localparam int COUNT_W    = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    restart_valid,
    input slot_t                   restart_slot,
    input logic  [ PORT_PTR_W-1:0] restart_fptr,
    input logic                    restart_rptr_valid,
    input logic  [ PORT_PTR_W-1:0] restart_rptr,
    input logic  [  NUM_SLOTS-1:0] shift_hot,
    input logic  [  NUM_SLOTS-1:0] append_hot,
    input logic  [CODE_WORD_W-1:0] append_bits,
    input logic  [    COUNT_W-1:0] append_count,
    input logic                    select_valid,
    input slot_t                   select_slot,
    input logic                    issue_valid,
    input slot_t                   issue_slot,
    input logic  [ PORT_PTR_W-1:0] issue_fptr,
    input slot_t                   look_slot,
    input slot_t                   read_slot
);

  typedef struct packed {
    logic [3:0]               look_window;
    logic signed [HELD_W-1:0] look_held;
    logic [PORT_PTR_W-1:0]    look_rptr;
    logic [PORT_PTR_W-1:0]    read_fptr;
    logic [PORT_PTR_W-1:0]    read_rptr;
    logic signed [HELD_W-1:0] read_held;
    logic [NUM_SLOTS-1:0]     low;
    logic [NUM_SLOTS-1:0]     starved;
    logic [NUM_SLOTS-1:0]     pending;
  } stream_out_t;

  localparam int BUFFER_BITS = 96;

  // Find the first bit that must be clear
  // A deficit of exactly 128 drops nothing, since the drop is 7 bits, so a word landing there
  // is kept whole while its count leaves the held count below -64.
  function automatic logic [HELD_W-1:0] clear_from(logic signed [HELD_W-1:0] held);
    if (held >= 0) return held;
    if (held >= -64) return '0;
    return held + 8'sd128;
  endfunction

  stream_out_t                 original;
  stream_out_t                 mutant;
  logic                        started = 1'b0;
  logic        [NUM_SLOTS-1:0] restarted = '0;

  kg_code_fetch_stream u_original (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart_valid     (restart_valid),
      .restart_slot      (restart_slot),
      .restart_fptr      (restart_fptr),
      .restart_rptr_valid(restart_rptr_valid),
      .restart_rptr      (restart_rptr),
      .shift_hot         (shift_hot),
      .append_hot        (append_hot),
      .append_bits       (append_bits),
      .append_count      (append_count),
      .select_valid      (select_valid),
      .select_slot       (select_slot),
      .issue_valid       (issue_valid),
      .issue_slot        (issue_slot),
      .issue_fptr        (issue_fptr),
      .look_slot         (look_slot),
      .look_window       (original.look_window),
      .look_held         (original.look_held),
      .look_rptr         (original.look_rptr),
      .read_slot         (read_slot),
      .read_fptr         (original.read_fptr),
      .read_rptr         (original.read_rptr),
      .read_held         (original.read_held),
      .low               (original.low),
      .starved           (original.starved),
      .pending           (original.pending)
  );

  kg_code_fetch_stream_m41 u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart_valid     (restart_valid),
      .restart_slot      (restart_slot),
      .restart_fptr      (restart_fptr),
      .restart_rptr_valid(restart_rptr_valid),
      .restart_rptr      (restart_rptr),
      .shift_hot         (shift_hot),
      .append_hot        (append_hot),
      .append_bits       (append_bits),
      .append_count      (append_count),
      .select_valid      (select_valid),
      .select_slot       (select_slot),
      .issue_valid       (issue_valid),
      .issue_slot        (issue_slot),
      .issue_fptr        (issue_fptr),
      .look_slot         (look_slot),
      .look_window       (mutant.look_window),
      .look_held         (mutant.look_held),
      .look_rptr         (mutant.look_rptr),
      .read_slot         (read_slot),
      .read_fptr         (mutant.read_fptr),
      .read_rptr         (mutant.read_rptr),
      .read_held         (mutant.read_held),
      .low               (mutant.low),
      .starved           (mutant.starved),
      .pending           (mutant.pending)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      a_reset_first : assert (restarted == '0);
    end
  end

  // Start both copies from the same unreset storage
  always_comb begin
    if (!started) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assume (u_original.buffer[slot] == u_mutant.buffer[slot]);
        assume (u_original.fetch_ptr[slot] == u_mutant.fetch_ptr[slot]);
        assume (u_original.reload_ptr[slot] == u_mutant.reload_ptr[slot]);
      end
    end
  end

  // Note slots restarted since reset
  always_ff @(posedge clk) begin
    if (!rst_n) restarted <= '0;
    else if (restart_valid) restarted[restart_slot] <= 1'b1;
  end

  // Land refills as the fetch unit does
  // A landing needs a restart since reset, because the buffers themselves are never reset.
  always_comb begin
    assume ((append_hot & (append_hot - 1'b1)) == '0);
    assume ((append_hot & ~restarted) == '0);
    assume ((append_bits >> append_count) == '0);
    if (|append_hot) assume (int'(u_original.base_held) + int'(append_count) <= BUFFER_BITS);
  end

  // Hold both copies in step, with nothing above the held count
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    always_comb begin
      a_same_buffer : assert (u_original.buffer[slot] == u_mutant.buffer[slot]);
      a_same_fetch_ptr : assert (u_original.fetch_ptr[slot] == u_mutant.fetch_ptr[slot]);
      a_same_reload_ptr : assert (u_original.reload_ptr[slot] == u_mutant.reload_ptr[slot]);
      if (started) begin
        a_same_held : assert (u_original.held[slot] == u_mutant.held[slot]);
      end
      for (int bit_index = 0; bit_index < BUFFER_BITS; bit_index++) begin
        if (restarted[slot] && HELD_W'(bit_index) >= clear_from(u_original.held[slot])) begin
          assert (!u_original.buffer[slot][bit_index]);
        end
      end
    end
  end

  // Compare every output
  always_comb begin
    if (rst_n) begin
      a_same_outputs : assert (original == mutant);
    end
  end

endmodule
