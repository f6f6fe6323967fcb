// Replica chip fetch

module kg_acq_chip_fetch
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int BUFFER_BITS  = 64,
    parameter  int REFILL_LEVEL = 32,
    localparam int PTR_W        = 14,
    localparam int HELD_W       = $clog2(BUFFER_BITS + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           kg_code_rd_if.client                  code_rd,
    // restart at a chip with both pointers
    input  logic                                 restart,
    input  logic                [CHIP_IDX_W-1:0] restart_chip,
    input  logic                [     PTR_W-1:0] restart_ptr_a,
    input  logic                [     PTR_W-1:0] restart_ptr_b,
    input  logic                [     PTR_W-1:0] reload_ptr_a,
    input  logic                [     PTR_W-1:0] reload_ptr_b,
    // step to the next chip
    input  logic                                 consume,
    // current chip and buffer levels
    output logic                                 chip,
    output logic                [    HELD_W-1:0] held_a,
    output logic                [    HELD_W-1:0] held_b
);

  localparam int NUM_STREAMS = 2;
  localparam int OFFSET_W = 5;
  localparam int COUNT_W = 6;
  localparam int LAST_WORD = (PRIMARY_N - 1) / CODE_WORD_W;
  localparam int LAST_WORD_BITS = PRIMARY_N - LAST_WORD * CODE_WORD_W;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic                valid;
    logic                stale;
    logic                stream;
    logic [OFFSET_W-1:0] offset;
    logic [COUNT_W-1:0]  count;
  } read_t;

  typedef struct packed {
    logic [CODE_ADDR_W-1:0] word;
    logic [OFFSET_W-1:0]    offset;
    logic [COUNT_W-1:0]     count;
    ptr_t                   next_ptr;
    logic [CHIP_IDX_W-1:0]  next_chip;
  } plan_t;

  // Stream state
  logic [BUFFER_BITS-1:0] buffer[NUM_STREAMS];
  logic [HELD_W-1:0] held[NUM_STREAMS];
  ptr_t fetch_ptr[NUM_STREAMS];
  logic [CHIP_IDX_W-1:0] fetch_chip[NUM_STREAMS];
  ptr_t reload_ptr[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] pending;
  logic active;

  // Request and return
  read_t request;
  read_t flight;
  read_t landing;
  logic request_free;
  logic [NUM_STREAMS-1:0] needy;
  logic pick_valid;
  logic pick;
  logic last_pick;
  plan_t plan[NUM_STREAMS];
  logic [CODE_ADDR_W-1:0] plan_word;
  logic [OFFSET_W-1:0] plan_offset;
  logic [COUNT_W-1:0] plan_count;
  ptr_t plan_next_ptr;
  logic [CHIP_IDX_W-1:0] plan_next_chip;
  logic landing_take;
  logic [CODE_WORD_W-1:0] landing_bits;

  // Choose a low stream, alternating on a tie
  assign request_free = !request.valid || code_rd.gnt[0];

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      needy[stream] = active && (held[stream] <= HELD_W'(REFILL_LEVEL)) && !pending[stream];
    end
  end

  assign pick_valid = request_free && !restart && code_rd.ready && (|needy);
  assign pick = (needy == 2'b11) ? !last_pick : needy[1];

  // Cut the read at the word, store or period end. Both streams are planned and the pick only
  // chooses between the plans, which keeps the buffer levels out of the pointer arithmetic.
  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      int offset;
      int word;
      int in_word;
      int left;
      int count;
      offset = int'(fetch_ptr[stream][OFFSET_W-1:0]);
      word = int'(fetch_ptr[stream][PTR_W-1:OFFSET_W]);
      in_word = (word == LAST_WORD) ? LAST_WORD_BITS - offset : CODE_WORD_W - offset;
      left = PRIMARY_LEN - int'(fetch_chip[stream]);
      count = (left < in_word) ? left : in_word;
      plan[stream].word = CODE_ADDR_W'(word);
      plan[stream].offset = OFFSET_W'(offset);
      plan[stream].count = COUNT_W'(count);
      if (count == left) begin
        plan[stream].next_ptr  = reload_ptr[stream];
        plan[stream].next_chip = '0;
      end else begin
        plan[stream].next_ptr = (word == LAST_WORD && count == in_word) ? '0 :
            fetch_ptr[stream] + ptr_t'(count);
        plan[stream].next_chip = fetch_chip[stream] + CHIP_IDX_W'(count);
      end
    end
  end

  assign plan_word      = plan[pick].word;
  assign plan_offset    = plan[pick].offset;
  assign plan_count     = plan[pick].count;
  assign plan_next_ptr  = plan[pick].next_ptr;
  assign plan_next_chip = plan[pick].next_chip;

  // Hold the request until granted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request   <= '0;
      last_pick <= 1'b0;
    end else if (request_free) begin
      request.valid  <= pick_valid;
      request.stale  <= 1'b0;
      request.stream <= pick;
      request.offset <= plan_offset;
      request.count  <= plan_count;
      if (pick_valid) last_pick <= pick;
    end else if (restart) begin
      request.stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_free && pick_valid) code_rd.addr[0] <= plan_word;
  end

  assign code_rd.req[0]   = request.valid;
  assign code_rd.store[0] = STORE_PRIMARY;

  // Follow the granted read to its word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight  <= '0;
      landing <= '0;
    end else begin
      flight        <= request;
      flight.valid  <= request.valid && code_rd.gnt[0];
      flight.stale  <= request.stale || restart;
      landing       <= flight;
      landing.stale <= flight.stale || restart;
    end
  end

  assign landing_take = code_rd.rvalid[0] && landing.valid && !landing.stale;
  assign landing_bits = (code_rd.rdata >> landing.offset) & CODE_WORD_W'((33'd1 << landing.count) - 33'd1);

  // Update pointers at the request
  always_ff @(posedge clk) begin
    if (restart) begin
      fetch_ptr[0]  <= restart_ptr_a;
      fetch_ptr[1]  <= restart_ptr_b;
      reload_ptr[0] <= reload_ptr_a;
      reload_ptr[1] <= reload_ptr_b;
      fetch_chip[0] <= restart_chip;
      fetch_chip[1] <= restart_chip;
    end else if (pick_valid) begin
      fetch_ptr[pick]  <= plan_next_ptr;
      fetch_chip[pick] <= plan_next_chip;
    end
  end

  // Shift out used chips and append landed bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      pending <= '0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) held[stream] <= '0;
    end else if (restart) begin
      active  <= 1'b1;
      pending <= '0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) held[stream] <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        logic [HELD_W-1:0] base_held;
        base_held = held[stream] - HELD_W'(consume);
        if (landing_take && landing.stream == 1'(stream)) begin
          held[stream]    <= base_held + HELD_W'(landing.count);
          pending[stream] <= 1'b0;
        end else begin
          held[stream] <= base_held;
        end
      end
      if (pick_valid) pending[pick] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      logic [BUFFER_BITS-1:0] base_buffer;
      logic [HELD_W-1:0] base_held;
      base_buffer = consume ? (buffer[stream] >> 1) : buffer[stream];
      base_held   = held[stream] - HELD_W'(consume);
      if (restart) begin
        buffer[stream] <= '0;
      end else if (landing_take && landing.stream == 1'(stream)) begin
        buffer[stream] <= base_buffer | (BUFFER_BITS'(landing_bits) << base_held);
      end else begin
        buffer[stream] <= base_buffer;
      end
    end
  end

  // Chip is the exclusive or of the two Legendre values
  assign chip   = buffer[0][0] ^ buffer[1][0];
  assign held_a = held[0];
  assign held_b = held[1];

endmodule
