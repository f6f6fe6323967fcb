// Acquisition snapshot store

module kg_acq_snapshot
  import kg_pkg::*;
  import kg_build_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = ACQ_SNAPSHOT_SAMPLES,
    localparam int RING_SAMPLES     = ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES,
    localparam int RING_W           = $clog2(RING_SAMPLES + 1)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
           kg_decim_if.sink                                    decim,
           kg_acq_snap_if.store                                snap,
    input  logic                                               enable,
    input  logic                [ANTENNA_W-1:0]                antenna,
    input  logic                                               freeze,
    input  logic                [          1:0]                read_hold,
    output logic                                               capture_bank,
    output logic                                               frozen_valid,
    output logic                [          1:0][ANTENNA_W-1:0] bank_antenna,
    output logic                [          1:0][   RING_W-1:0] bank_count,
    output sample_n_t           [          1:0]                bank_last_n
);

  // Pack nine samples to a word, so a full-size bank maps to nine 2048x39 macros, not eighty 256x32
  localparam int WORD_SAMPLES = 9;
  localparam int WORD_SLOT_W = $clog2(WORD_SAMPLES);
  localparam int WORD_W = WORD_SAMPLES * $bits(decim_sample_t);
  localparam int WORDS = (RING_SAMPLES + WORD_SAMPLES - 1) / WORD_SAMPLES;
  localparam int WORD_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int SNAP_COUNT_W = $clog2(SNAPSHOT_SAMPLES + 1);
  localparam int SNAPSHOTS = ACQ_SNAPSHOTS_PER_BANK;

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] word;
    logic [WORD_SLOT_W-1:0] slot;
  } ring_ptr_t;

  typedef logic [WORD_SAMPLES-1:0][$bits(decim_sample_t)-1:0] word_t;

  function automatic ring_ptr_t ring_ptr(input int address);
    ring_ptr_t ptr;
    ptr.word = WORD_ADDR_W'(address / WORD_SAMPLES);
    ptr.slot = WORD_SLOT_W'(address % WORD_SAMPLES);
    return ptr;
  endfunction

  function automatic ring_ptr_t [SNAPSHOTS-1:0] window_reset();
    ring_ptr_t [SNAPSHOTS-1:0] starts;
    for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
      starts[snapshot] = ring_ptr(snapshot * SNAPSHOT_SAMPLES);
    end
    return starts;
  endfunction

  localparam ring_ptr_t RING_LAST = ring_ptr(RING_SAMPLES - 1);
  localparam ring_ptr_t [SNAPSHOTS-1:0] WINDOW_RESET = window_reset();

  function automatic ring_ptr_t ring_next(input ring_ptr_t ptr);
    ring_ptr_t next;
    next = ptr;
    if (ptr == RING_LAST) begin
      next = '0;
    end else if (ptr.slot == WORD_SLOT_W'(WORD_SAMPLES - 1)) begin
      next.word = ptr.word + 1'b1;
      next.slot = '0;
    end else begin
      next.slot = ptr.slot + 1'b1;
    end
    return next;
  endfunction

  // Window snapshot starts of each bank, the first being the write pointer
  ring_ptr_t     [1:0][SNAPSHOTS-1:0] window_start;

  // Send a sample of the freeze cycle to the new capturing bank, so the frozen bank holds exactly
  // the window that the control checked
  logic                               target;
  logic                               sample_in;
  logic          [1:0]                antenna_switch;
  logic          [1:0]                gap;
  logic          [1:0]                restart;
  sample_n_t     [1:0]                bank_next_n;
  decim_sample_t                      sample_pick;

  assign target = capture_bank ^ freeze;
  assign sample_in = decim.valid && enable && !read_hold[target];

  // Judge each bank on its own, since the freeze that picks the target arrives late in the cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_restart
    assign antenna_switch[bank] = (antenna != bank_antenna[bank]);
    assign gap[bank] = (decim.sample_n != bank_next_n[bank]);
    assign restart[bank] = freeze || antenna_switch[bank] || gap[bank] || (bank_count[bank] == '0);
  end

  if (NUM_ANTENNAS > 1) begin : g_pick
    assign sample_pick = decim.sample[antenna];
  end else begin : g_pick_one
    assign sample_pick = decim.sample[0];
  end

  // Bank roles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_bank <= 1'b0;
      frozen_valid <= 1'b0;
    end else if (freeze) begin
      capture_bank <= ~capture_bank;
      frozen_valid <= 1'b1;
    end
  end

  // Ring state of each bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_count[bank]   <= '0;
        bank_antenna[bank] <= '0;
        bank_last_n[bank]  <= '0;
        bank_next_n[bank]  <= '0;
        window_start[bank] <= WINDOW_RESET;
      end else if (target == 1'(bank)) begin
        if (freeze || antenna_switch[bank]) begin
          bank_antenna[bank] <= antenna;
        end

        if (sample_in) begin
          bank_count[bank]     <= restart[bank] ? RING_W'(1) :
              (bank_count[bank] == RING_W'(RING_SAMPLES)) ? bank_count[bank] : bank_count[bank] + 1'b1;
          bank_last_n[bank] <= decim.sample_n;
          bank_next_n[bank] <= decim.sample_n + sample_n_t'(DECIMATION);
          for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
            window_start[bank][snapshot] <= ring_next(window_start[bank][snapshot]);
          end
        end else if (freeze || antenna_switch[bank]) begin
          bank_count[bank] <= '0;
        end
      end
    end
  end

  // Read-modify-write of each captured sample
  logic          merge_pending;
  logic          merge_bank;
  ring_ptr_t     merge_ptr;
  decim_sample_t merge_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_pending <= 1'b0;
    end else begin
      merge_pending <= sample_in;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_in) begin
      merge_bank   <= target;
      merge_ptr    <= window_start[target][0];
      merge_sample <= sample_pick;
    end
  end

  // Read stream state
  logic                         read_active;
  logic                         read_bank;
  ring_ptr_t                    read_ptr;
  logic      [SNAP_COUNT_W-1:0] read_left;
  logic                         read_first;
  logic                         fetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_first  <= 1'b0;
    end else if (snap.start) begin
      read_active <= 1'b1;
      read_first  <= 1'b1;
    end else if (read_active) begin
      read_first <= 1'b0;
      if (read_left == SNAP_COUNT_W'(1)) begin
        read_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap.start) begin
      read_bank <= snap.bank;
      read_ptr  <= window_start[snap.bank][snap.snapshot];
      read_left <= SNAP_COUNT_W'(SNAPSHOT_SAMPLES);
    end else if (read_active) begin
      read_ptr  <= ring_next(read_ptr);
      read_left <= read_left - 1'b1;
    end
  end

  assign fetch = read_active && (read_first || (read_ptr.slot == '0));

  // Bank memories
  word_t [1:0] bank_rdata;
  word_t       merge_word;
  logic        merge_read;

  assign merge_read = sample_in;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                   ram_en;
    logic                   ram_we;
    logic [WORD_ADDR_W-1:0] ram_addr;

    always_comb begin
      ram_en   = 1'b0;
      ram_we   = 1'b0;
      ram_addr = read_ptr.word;
      if (merge_pending && merge_bank == 1'(bank)) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = merge_ptr.word;
      end else if (merge_read && target == 1'(bank)) begin
        ram_en   = 1'b1;
        ram_addr = window_start[bank][0].word;
      end else if (fetch && read_bank == 1'(bank)) begin
        ram_en = 1'b1;
      end
    end

    kg_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(merge_word),
        .rdata(bank_rdata[bank])
    );
  end

  // Merge the new sample into its word
  always_comb begin
    merge_word = bank_rdata[merge_bank];
    merge_word[merge_ptr.slot] = merge_sample;
  end

  // Select each sample from the fetched word
  logic                    fetched;
  logic                    out_pending;
  logic                    out_bank;
  logic  [WORD_SLOT_W-1:0] out_slot;
  word_t                   word_hold;
  word_t                   word_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_pending <= 1'b0;
    end else begin
      out_pending <= read_active;
    end
  end

  always_ff @(posedge clk) begin
    fetched  <= fetch;
    out_bank <= read_bank;
    out_slot <= read_ptr.slot;
  end

  assign word_now = fetched ? bank_rdata[out_bank] : word_hold;

  always_ff @(posedge clk) begin
    if (out_pending) begin
      word_hold <= word_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap.valid <= 1'b0;
    end else begin
      snap.valid <= out_pending;
    end
  end

  // Give zero for a slot past the word, which the pointer never reaches, so that no read is unknown
  always_ff @(posedge clk) begin
    if (out_pending) begin
      snap.sample <= (out_slot < WORD_SLOT_W'(WORD_SAMPLES)) ? decim_sample_t'(word_now[out_slot]) : '0;
    end
  end

endmodule
