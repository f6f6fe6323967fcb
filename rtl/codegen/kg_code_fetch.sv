// Per-lane code chip fetch

module kg_code_fetch
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // store port (one client of kg_code_rd_if, connected by the lane array)
    output logic                              rd_req,
    output code_store_e                       rd_store,
    output logic            [CODE_ADDR_W-1:0] rd_addr,
    input  logic                              rd_gnt,
    input  logic                              rd_rvalid,
    input  logic            [CODE_WORD_W-1:0] rd_data,
    input  logic                              store_ready,
    // channel load
    input  logic                              load_valid,
    input  slot_t                             load_slot,
    input  logic            [ CHIP_IDX_W-1:0] load_chip,
    input  logic            [  SEC_IDX_W-1:0] load_sec_idx,
    input  primary_code_t                     load_data_code,
    input  primary_code_t                     load_pilot_code,
    input  secondary_code_t                   load_sec_code,
    output logic                              load_ready,
    // chip lookup
    input  logic                              look_valid,
    input  slot_t                             look_slot,
    input  logic            [ CHIP_IDX_W-1:0] look_chip,
    input  logic            [  SEC_IDX_W-1:0] look_sec_idx,
    output logic                              chip_valid,
    output logic            [            2:0] data_chips,
    output logic            [            2:0] pilot_chips,
    output logic                              sec_chip,
    output logic                              chips_ok
);

  localparam int NUM_SLOTS = CHANNELS_PER_LANE;
  localparam int NUM_STREAMS = 6;
  localparam int NUM_PRIMARY = 4;
  localparam int STREAM_W = 3;
  localparam int PICK_WIDTH = NUM_STREAMS * NUM_SLOTS;
  localparam int PICK_W = $clog2(PICK_WIDTH);
  localparam int PTR_W = 14;
  localparam int HELD_W = 8;
  localparam int COUNT_W = 6;
  localparam int OFFSET_W = 5;
  localparam int BUFFER_BITS = 96;
  localparam int REFILL_LEVEL = 64;
  localparam int MIN_PRIMARY = 4;
  localparam int MIN_SECONDARY = 2;
  localparam int LOAD_GAP = 384;
  localparam int GAP_W = $clog2(LOAD_GAP + 1);

  // Stream order: data a, data b, pilot a, pilot b, secondary a, secondary b
  function automatic int stream_n(input int stream);
    return (stream < NUM_PRIMARY) ? PRIMARY_N : SECONDARY_N;
  endfunction

  typedef logic [PTR_W-1:0] ptr_t;

  // Pipeline entries
  typedef struct packed {
    logic                valid;
    logic                stale;
    logic [STREAM_W-1:0] stream;
    slot_t               slot;
  } sel_entry_t;

  typedef struct packed {
    logic                valid;
    logic                stale;
    logic [STREAM_W-1:0] stream;
    slot_t               slot;
    ptr_t                fptr;
    ptr_t                rptr;
    logic [COUNT_W-1:0]  remaining;
  } plan_entry_t;

  typedef struct packed {
    logic                valid;
    logic                stale;
    logic [STREAM_W-1:0] stream;
    slot_t               slot;
    logic [OFFSET_W-1:0] offset;
    logic [COUNT_W-1:0]  count;
  } read_entry_t;

  typedef struct packed {
    logic                stale;
    logic [STREAM_W-1:0] stream;
    slot_t               slot;
    logic [OFFSET_W-1:0] offset;
    logic [COUNT_W-1:0]  count;
  } return_entry_t;

  typedef struct packed {
    logic [CODE_WORD_W-1:0] bits;
    logic [COUNT_W-1:0]     count;
  } land_entry_t;

  // Stream ports
  logic [NUM_STREAMS-1:0] restart_valid;
  slot_t restart_slot;
  ptr_t [NUM_STREAMS-1:0] restart_fptr;
  logic restart_rptr_valid;
  logic [NUM_STREAMS-1:0] select_valid;
  logic [NUM_STREAMS-1:0] issue_valid;
  ptr_t issue_fptr;
  logic [NUM_STREAMS-1:0][3:0] look_window;
  logic signed [HELD_W-1:0] look_held[NUM_STREAMS];
  ptr_t [NUM_STREAMS-1:0] look_rptr;
  ptr_t [NUM_STREAMS-1:0] read_fptr;
  ptr_t [NUM_STREAMS-1:0] read_rptr;
  logic signed [HELD_W-1:0] read_held[NUM_STREAMS];
  logic [NUM_STREAMS-1:0][NUM_SLOTS-1:0] stream_low;
  logic [NUM_STREAMS-1:0][NUM_SLOTS-1:0] stream_starved;
  logic [NUM_STREAMS-1:0][NUM_SLOTS-1:0] stream_pending;

  // Slot state
  logic [NUM_SLOTS-1:0] active;
  logic [CHIP_IDX_W-1:0] chip_now[NUM_SLOTS];
  logic [SEC_IDX_W-1:0] sec_now[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] sec_resync;
  logic [NUM_STREAMS-1:0][NUM_SLOTS-1:0] filling;
  logic [GAP_W-1:0] gap_count;

  // Load pipeline
  logic load_accept;
  logic load0_valid;
  slot_t load0_slot;
  logic [CHIP_IDX_W-1:0] load0_chip;
  logic [SEC_IDX_W-1:0] load0_sec;
  primary_code_t load0_data_code;
  primary_code_t load0_pilot_code;
  secondary_code_t load0_sec_code;
  ptr_t [NUM_STREAMS-1:0] load0_reload;
  logic load1_valid;
  logic load1_fire;
  slot_t load1_slot;
  logic [CHIP_IDX_W-1:0] load1_chip;
  logic [SEC_IDX_W-1:0] load1_sec;
  ptr_t [NUM_STREAMS-1:0] load1_reload;
  ptr_t [NUM_STREAMS-1:0] load1_start;

  // Lookup decision
  logic look_load_hit;
  logic look_again;
  logic look_was_active;
  logic [CHIP_IDX_W-1:0] chip_was;
  logic [SEC_IDX_W-1:0] sec_was;
  logic [CHIP_IDX_W-1:0] chip_next;
  logic [SEC_IDX_W-1:0] sec_next;
  logic look_chip_step;
  logic look_chip_hold;
  logic look_sec_step;
  logic look_sec_hold;

  // Lookup stage
  logic look1_valid;
  slot_t look1_slot;
  // Give every stream its own copy of the lookup slot to split the fan-out into the buffers
  (* keep *) slot_t look1_stream_slot[NUM_STREAMS];
  // The step decision is copied per stream for the same reason
  (* keep *) logic [NUM_STREAMS-1:0] look1_stream_step;
  (* keep *) logic [NUM_SLOTS-1:0] look1_shift_hot[NUM_STREAMS];
  logic [CHIP_IDX_W-1:0] look1_chip;
  logic [SEC_IDX_W-1:0] look1_sec;
  logic look_active;
  logic chip_jump;
  logic sec_jump;
  logic primary_restart;
  logic secondary_restart;
  logic [CHIP_IDX_W-1:0] jump_first;
  ptr_t [NUM_STREAMS-1:0] jump_start;
  logic [NUM_STREAMS-1:0][2:0] window_after;
  logic [NUM_STREAMS-1:0] stream_has;
  logic primary_ok;
  logic secondary_ok;
  logic result_ok;

  // Refill pipeline
  logic [PICK_WIDTH-1:0] needy;
  logic [PICK_WIDTH-1:0] fill_needy;
  logic [PICK_WIDTH-1:0] fill_starved;
  logic starved_found;
  logic [PICK_W-1:0] starved_index;
  logic fill_found;
  logic [PICK_W-1:0] fill_index;
  logic normal_found;
  logic [PICK_W-1:0] normal_index;
  logic [PICK_W-1:0] fill_pointer;
  logic [PICK_W-1:0] normal_pointer;
  logic pick_fire;
  logic pick_fill;
  logic [PICK_W-1:0] pick_index;
  logic [STREAM_W-1:0] pick_stream;
  slot_t pick_slot;

  sel_entry_t sel_q;
  (* keep *) logic [NUM_STREAMS-1:0] sel_stream_hot;
  (* keep *) logic [NUM_STREAMS-1:0] sel_held_hot;
  logic sel_secondary;
  (* keep *) slot_t sel_stream_slot[NUM_STREAMS];
  plan_entry_t plan_q;
  plan_entry_t plan_d;
  read_entry_t req_q;
  read_entry_t req_d;
  return_entry_t ret0_q;
  return_entry_t ret1_q;
  land_entry_t land_q;
  // Each stream gets its own landing select, one bit per slot, to keep the decode off the buffer writes
  (* keep *) logic [NUM_SLOTS-1:0] land_hot[NUM_STREAMS];
  logic land_stale;
  logic req_free;
  logic plan_take;
  logic plan_free;
  logic sel_take;
  logic sel_free;
  logic plan_issue;
  ptr_t plan_next_fptr;

  // Streams
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    kg_code_fetch_stream #(
        .N           (stream_n(stream)),
        .BUFFER_BITS (BUFFER_BITS),
        .REFILL_LEVEL(REFILL_LEVEL),
        .MIN_HELD    ((stream < NUM_PRIMARY) ? MIN_PRIMARY : MIN_SECONDARY)
    ) u_stream (
        .clk               (clk),
        .rst_n             (rst_n),
        .restart_valid     (restart_valid[stream]),
        .restart_slot      (restart_slot),
        .restart_fptr      (restart_fptr[stream]),
        .restart_rptr_valid(restart_rptr_valid),
        .restart_rptr      (load1_reload[stream]),
        .shift_hot         (look1_shift_hot[stream]),
        .append_hot        (land_hot[stream]),
        .append_bits       (land_q.bits),
        .append_count      (land_q.count),
        .select_valid      (select_valid[stream]),
        .select_slot       (pick_slot),
        .issue_valid       (issue_valid[stream]),
        .issue_slot        (plan_q.slot),
        .issue_fptr        (issue_fptr),
        .look_slot         (look1_stream_slot[stream]),
        .look_window       (look_window[stream]),
        .look_held         (look_held[stream]),
        .look_rptr         (look_rptr[stream]),
        .read_slot         (sel_stream_slot[stream]),
        .read_fptr         (read_fptr[stream]),
        .read_rptr         (read_rptr[stream]),
        .read_held         (read_held[stream]),
        .low               (stream_low[stream]),
        .starved           (stream_starved[stream]),
        .pending           (stream_pending[stream])
    );
  end

  // Restarts invalidate any read in flight for the same stream
  function automatic logic restart_hits(input slot_t slot, input logic [STREAM_W-1:0] stream,
                                        input logic [NUM_STREAMS-1:0] valid, input slot_t restart);
    logic hit;
    hit = 1'b0;
    for (int index = 0; index < NUM_STREAMS; index++) begin
      if (stream == STREAM_W'(index)) hit = valid[index];
    end
    return hit && (restart == slot);
  endfunction

  // Loads

  assign load_accept = load_valid && load_ready;
  assign load_ready  = rst_n && store_ready && (gap_count == '0) && !load0_valid && !load1_valid && !(|filling);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_count   <= '0;
      load0_valid <= 1'b0;
      load1_valid <= 1'b0;
    end else begin
      if (load_accept) gap_count <= GAP_W'(LOAD_GAP);
      else if (gap_count != '0) gap_count <= gap_count - 1'b1;
      load0_valid <= load_accept;
      load1_valid <= load0_valid || (load1_valid && !load1_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (load_accept) begin
      load0_slot       <= load_slot;
      load0_chip       <= load_chip;
      load0_sec        <= load_sec_idx;
      load0_data_code  <= load_data_code;
      load0_pilot_code <= load_pilot_code;
      load0_sec_code   <= load_sec_code;
    end
  end

  // Reload pointers p - 1 and p - 1 + w
  function automatic ptr_t reload_a(input int p, input int n);
    return ptr_t'((p == 0) ? n - 1 : p - 1);
  endfunction

  function automatic ptr_t reload_b(input int p, input int w, input int n);
    int sum;
    sum = int'(reload_a(p, n)) + w;
    return ptr_t'((sum >= n) ? sum - n : sum);
  endfunction

  assign load0_reload[0] = reload_a(int'(load0_data_code.p), PRIMARY_N);
  assign load0_reload[1] = reload_b(int'(load0_data_code.p), int'(load0_data_code.w), PRIMARY_N);
  assign load0_reload[2] = reload_a(int'(load0_pilot_code.p), PRIMARY_N);
  assign load0_reload[3] = reload_b(int'(load0_pilot_code.p), int'(load0_pilot_code.w), PRIMARY_N);
  assign load0_reload[4] = reload_a(int'(load0_sec_code.p), SECONDARY_N);
  assign load0_reload[5] = reload_b(int'(load0_sec_code.p), int'(load0_sec_code.w), SECONDARY_N);

  always_ff @(posedge clk) begin
    if (load0_valid) begin
      load1_slot   <= load0_slot;
      load1_chip   <= load0_chip;
      load1_sec    <= load0_sec;
      load1_reload <= load0_reload;
    end
  end

  // Start one chip early on the primary codes, at the index on the secondary
  function automatic ptr_t start_ptr(input int first, input int reload, input int n);
    int sum;
    sum = first + reload;
    return ptr_t'((sum >= n) ? sum - n : sum);
  endfunction

  function automatic int previous_chip(input int chip);
    return (chip == 0) ? PRIMARY_LEN - 1 : chip - 1;
  endfunction

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_start
    if (stream < NUM_PRIMARY) begin : g_primary
      assign load1_start[stream] = start_ptr(previous_chip(int'(load1_chip)), int'(load1_reload[stream]), PRIMARY_N);
      assign jump_start[stream]  = start_ptr(int'(jump_first), int'(look_rptr[stream]), PRIMARY_N);
    end else begin : g_secondary
      assign load1_start[stream] = start_ptr(int'(load1_sec), int'(load1_reload[stream]), SECONDARY_N);
      assign jump_start[stream]  = start_ptr(int'(look1_sec), int'(look_rptr[stream]), SECONDARY_N);
    end
  end

  // A restart from the lookup stage holds the load back one cycle
  assign load1_fire = load1_valid && !primary_restart && !secondary_restart;

  always_comb begin
    restart_rptr_valid = load1_fire;
    restart_slot = load1_fire ? load1_slot : look1_slot;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      restart_fptr[stream]  = load1_fire ? load1_start[stream] : jump_start[stream];
      restart_valid[stream] = load1_fire || ((stream < NUM_PRIMARY) ? primary_restart : secondary_restart);
    end
  end

  // Lookups

  // Take the slot state as the lookup stage will leave it, with a load in that stage first
  assign look_load_hit   = load1_fire && (load1_slot == look_slot);
  assign look_again      = look_active && (look1_slot == look_slot);
  assign look_was_active = active[look_slot] || look_load_hit;

  always_comb begin
    if (look_load_hit) begin
      chip_was = load1_chip;
      sec_was  = load1_sec;
    end else if (look_again) begin
      chip_was = look1_chip;
      sec_was  = look1_sec;
    end else begin
      chip_was = chip_now[look_slot];
      sec_was  = sec_now[look_slot];
    end
  end

  // Classify the step of each index a cycle ahead
  assign chip_next = (chip_was == CHIP_IDX_W'(PRIMARY_LEN - 1)) ? '0 : chip_was + 1'b1;
  assign sec_next = (sec_was == SEC_IDX_W'(SECONDARY_LEN - 1)) ? '0 : sec_was + 1'b1;
  assign look_chip_step = (look_chip == chip_next);
  assign look_chip_hold = (look_chip == chip_was);
  assign look_sec_step = (look_sec_idx == sec_next);
  assign look_sec_hold = (look_sec_idx == sec_was);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look1_valid       <= 1'b0;
      look_active       <= 1'b0;
      primary_restart   <= 1'b0;
      secondary_restart <= 1'b0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) look1_shift_hot[stream] <= '0;
    end else begin
      look1_valid       <= look_valid;
      look_active       <= look_valid && look_was_active;
      primary_restart   <= look_valid && look_was_active && !look_chip_step && !look_chip_hold;
      secondary_restart <= look_valid && look_was_active && !look_sec_step && !look_sec_hold;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          look1_shift_hot[stream][slot] <= look_valid && look_was_active && (look_slot == slot_t'(slot)) &&
              ((stream < NUM_PRIMARY) ? look_chip_step : look_sec_step);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    look1_slot <= look_slot;
    look1_chip <= look_chip;
    look1_sec  <= look_sec_idx;
    chip_jump  <= !look_chip_step && !look_chip_hold;
    sec_jump   <= !look_sec_step && !look_sec_hold;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      look1_stream_slot[stream] <= look_slot;
      look1_stream_step[stream] <= (stream < NUM_PRIMARY) ? look_chip_step : look_sec_step;
    end
  end

  assign jump_first = CHIP_IDX_W'(previous_chip(int'(look1_chip)));

  // Pick the chips after any step
  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      window_after[stream] = look1_stream_step[stream] ? look_window[stream][3:1] : look_window[stream][2:0];
      stream_has[stream]   = (int'(look_held[stream]) - int'(look1_stream_step[stream])) >=
          ((stream < NUM_PRIMARY) ? 3 : 1);
    end
  end

  assign primary_ok = &stream_has[NUM_PRIMARY-1:0];
  assign secondary_ok = stream_has[4] && stream_has[5] && !sec_jump;
  assign result_ok = look_active && !chip_jump && primary_ok && (secondary_ok || sec_jump || sec_resync[look1_slot]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_valid <= 1'b0;
      chips_ok   <= 1'b0;
    end else begin
      chip_valid <= look1_valid;
      chips_ok   <= look1_valid && result_ok;
    end
  end

  always_ff @(posedge clk) begin
    data_chips  <= result_ok ? (window_after[0] ^ window_after[1]) : '0;
    pilot_chips <= result_ok ? (window_after[2] ^ window_after[3]) : '0;
    sec_chip    <= (result_ok && secondary_ok) ? (window_after[4][0] ^ window_after[5][0]) : 1'b0;
  end

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= '0;
      sec_resync <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (!stream_low[4][slot] && !stream_low[5][slot]) sec_resync[slot] <= 1'b0;
      end
      if (secondary_restart) sec_resync[look1_slot] <= 1'b1;
      if (load1_fire) begin
        active[load1_slot]     <= 1'b1;
        sec_resync[load1_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (load1_fire && load1_slot == slot_t'(slot)) begin
        chip_now[slot] <= load1_chip;
        sec_now[slot]  <= load1_sec;
      end else if (look_active && look1_slot == slot_t'(slot)) begin
        chip_now[slot] <= look1_chip;
        sec_now[slot]  <= look1_sec;
      end
    end
  end

  // Filling streams are served first until they pass the refill level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (restart_valid[stream] && restart_slot == slot_t'(slot) && (load1_fire || stream < NUM_PRIMARY)) begin
            filling[stream][slot] <= 1'b1;
          end else if (!stream_low[stream][slot]) begin
            filling[stream][slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Refill choice

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        needy[stream*NUM_SLOTS+slot] = stream_low[stream][slot] && !stream_pending[stream][slot] && active[slot];
        fill_needy[stream*NUM_SLOTS+slot] = needy[stream*NUM_SLOTS+slot] && filling[stream][slot];
        fill_starved[stream*NUM_SLOTS+slot] = fill_needy[stream*NUM_SLOTS+slot] && stream_starved[stream][slot];
      end
    end
  end

  kg_codegen_rr_pick #(
      .WIDTH(PICK_WIDTH)
  ) u_pick_starved (
      .request(fill_starved),
      .pointer(fill_pointer),
      .found  (starved_found),
      .index  (starved_index)
  );

  kg_codegen_rr_pick #(
      .WIDTH(PICK_WIDTH)
  ) u_pick_fill (
      .request(fill_needy),
      .pointer(fill_pointer),
      .found  (fill_found),
      .index  (fill_index)
  );

  kg_codegen_rr_pick #(
      .WIDTH(PICK_WIDTH)
  ) u_pick_normal (
      .request(needy),
      .pointer(normal_pointer),
      .found  (normal_found),
      .index  (normal_index)
  );

  assign pick_fill   = starved_found || fill_found;
  assign pick_index  = starved_found ? starved_index : (fill_found ? fill_index : normal_index);
  assign pick_fire   = sel_free && normal_found;
  assign pick_stream = STREAM_W'(pick_index >> SLOT_W);
  assign pick_slot   = pick_index[SLOT_W-1:0];

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      select_valid[stream] = pick_fire && (pick_stream == STREAM_W'(stream));
    end
  end

  function automatic logic [PICK_W-1:0] pointer_after(input logic [PICK_W-1:0] index);
    return (index == PICK_W'(PICK_WIDTH - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pointer   <= '0;
      normal_pointer <= '0;
    end else if (pick_fire) begin
      if (pick_fill) fill_pointer <= pointer_after(pick_index);
      else normal_pointer <= pointer_after(pick_index);
    end
  end

  // Refill pipeline: choose, plan, request, return, land

  assign req_free   = !req_q.valid || rd_gnt;
  assign plan_issue = plan_q.valid && !plan_q.stale && req_free;
  assign plan_take  = plan_q.valid && (plan_q.stale || req_free);
  assign plan_free  = !plan_q.valid || plan_take;
  assign sel_take   = sel_q.valid && (sel_q.stale || plan_free);
  assign sel_free   = !sel_q.valid || sel_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q <= '0;
    end else if (sel_free) begin
      sel_q.valid  <= pick_fire;
      sel_q.stale  <= restart_hits(pick_slot, pick_stream, restart_valid, restart_slot);
      sel_q.stream <= pick_stream;
      sel_q.slot   <= pick_slot;
    end else begin
      sel_q.stale <= sel_q.stale || restart_hits(sel_q.slot, sel_q.stream, restart_valid, restart_slot);
    end
  end

  // Decode the chosen stream early and copy its slot per stream for the plan stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_stream_hot <= NUM_STREAMS'(1);
      sel_held_hot   <= NUM_STREAMS'(1);
      sel_secondary  <= 1'b0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) sel_stream_slot[stream] <= '0;
    end else if (sel_free) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        sel_stream_hot[stream]  <= (pick_stream == STREAM_W'(stream));
        sel_held_hot[stream]    <= (pick_stream == STREAM_W'(stream));
        sel_stream_slot[stream] <= pick_slot;
      end
      sel_secondary <= (pick_stream >= STREAM_W'(NUM_PRIMARY));
    end
  end

  // Chip index of the next value to fetch, and chips left to the epoch
  // The index is left unwrapped, because only the 32 chips on either side of the period end can cut the read.
  always_comb begin
    logic signed [CHIP_IDX_W+1:0] word;
    logic signed [CHIP_IDX_W+1:0] held;
    logic signed [CHIP_IDX_W+1:0] first;
    logic signed [CHIP_IDX_W+1:0] len;
    ptr_t fptr;
    ptr_t rptr;
    word = (CHIP_IDX_W + 2)'(CODE_WORD_W);
    held = '0;
    fptr = '0;
    rptr = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (sel_held_hot[stream]) held = (CHIP_IDX_W + 2)'(read_held[stream]);
      if (sel_stream_hot[stream]) begin
        fptr = read_fptr[stream];
        rptr = read_rptr[stream];
      end
    end
    if (!sel_secondary) begin
      first = $signed({2'b00, chip_now[sel_q.slot]}) - (CHIP_IDX_W + 2)'(1) + held;
      len   = (CHIP_IDX_W + 2)'(PRIMARY_LEN);
    end else begin
      first = $signed((CHIP_IDX_W + 2)'(sec_now[sel_q.slot])) + held;
      len   = (CHIP_IDX_W + 2)'(SECONDARY_LEN);
    end
    plan_d.valid  = sel_q.valid && !sel_q.stale;
    plan_d.stale  = restart_hits(sel_q.slot, sel_q.stream, restart_valid, restart_slot);
    plan_d.stream = sel_q.stream;
    plan_d.slot   = sel_q.slot;
    plan_d.fptr   = fptr;
    plan_d.rptr   = rptr;
    if (first < 0 && first >= -word) begin
      plan_d.remaining = COUNT_W'(-first);
    end else if (first < len && first >= len - word) begin
      plan_d.remaining = COUNT_W'(len - first);
    end else begin
      plan_d.remaining = COUNT_W'(CODE_WORD_W + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_q <= '0;
    end else if (plan_free) begin
      plan_q <= sel_take ? plan_d : '0;
    end else begin
      plan_q.stale <= plan_q.stale || restart_hits(plan_q.slot, plan_q.stream, restart_valid, restart_slot);
    end
  end

  // Cut the read at the word, store or period end
  always_comb begin
    int   offset;
    int   word;
    int   in_word;
    int   count;
    int   last_word;
    int   n;
    logic epoch_end;
    logic store_end;
    n = (plan_q.stream < STREAM_W'(NUM_PRIMARY)) ? PRIMARY_N : SECONDARY_N;
    last_word = (n - 1) / CODE_WORD_W;
    offset = int'(plan_q.fptr[OFFSET_W-1:0]);
    word = int'(plan_q.fptr[PTR_W-1:OFFSET_W]);
    in_word = (word == last_word) ? n - last_word * CODE_WORD_W - offset : CODE_WORD_W - offset;
    count = (int'(plan_q.remaining) < in_word) ? int'(plan_q.remaining) : in_word;
    epoch_end = (count == int'(plan_q.remaining));
    store_end = (word == last_word) && (count == in_word);
    if (epoch_end) plan_next_fptr = plan_q.rptr;
    else if (store_end) plan_next_fptr = '0;
    else plan_next_fptr = plan_q.fptr + ptr_t'(count);
    req_d.valid  = plan_issue;
    req_d.stale  = restart_hits(plan_q.slot, plan_q.stream, restart_valid, restart_slot);
    req_d.stream = plan_q.stream;
    req_d.slot   = plan_q.slot;
    req_d.offset = OFFSET_W'(offset);
    req_d.count  = COUNT_W'(count);
  end

  assign issue_fptr = plan_next_fptr;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      issue_valid[stream] = plan_issue && (plan_q.stream == STREAM_W'(stream));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (req_free) begin
      req_q <= req_d;
    end else begin
      req_q.stale <= req_q.stale || restart_hits(req_q.slot, req_q.stream, restart_valid, restart_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (plan_issue) begin
      rd_store <= (plan_q.stream < STREAM_W'(NUM_PRIMARY)) ? STORE_PRIMARY : STORE_SECONDARY;
      rd_addr  <= CODE_ADDR_W'(plan_q.fptr[PTR_W-1:OFFSET_W]);
    end
  end

  assign rd_req = req_q.valid;

  // Follow each granted read to its return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret0_q <= '0;
      ret1_q <= '0;
    end else begin
      ret0_q.stale  <= req_q.stale || restart_hits(req_q.slot, req_q.stream, restart_valid, restart_slot);
      ret0_q.stream <= req_q.stream;
      ret0_q.slot   <= req_q.slot;
      ret0_q.offset <= req_q.offset;
      ret0_q.count  <= req_q.count;
      ret1_q        <= ret0_q;
      ret1_q.stale  <= ret0_q.stale || restart_hits(ret0_q.slot, ret0_q.stream, restart_valid, restart_slot);
    end
  end

  assign land_stale = ret1_q.stale || restart_hits(ret1_q.slot, ret1_q.stream, restart_valid, restart_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_q <= '0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) land_hot[stream] <= '0;
    end else begin
      land_q.bits  <= (rd_data >> ret1_q.offset) & CODE_WORD_W'((33'd1 << ret1_q.count) - 33'd1);
      land_q.count <= ret1_q.count;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          land_hot[stream][slot] <= rd_rvalid && !land_stale && (ret1_q.stream == STREAM_W'(stream)) &&
              (ret1_q.slot == slot_t'(slot));
        end
      end
    end
  end

endmodule
