// Secondary code pointer stream

module kg_sec_sync_stream
  import kg_pkg::*;
#(
    parameter  int BUFFER_BITS = 64,
    localparam int PTR_W       = 12,
    localparam int LEFT_W      = SEC_IDX_W + 1,
    localparam int HELD_W      = $clog2(BUFFER_BITS + 1),
    localparam int OFFSET_W    = 5,
    localparam int COUNT_W     = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // restart at a new pointer
    input  logic                        start,
    input  logic [           PTR_W-1:0] start_ptr,
    input  logic [          LEFT_W-1:0] start_left,
    input  logic [           PTR_W-1:0] reload_ptr,
    // word reads
    input  logic                        enable,
    output logic                        want,
    output logic [          HELD_W-1:0] held,
    input  logic                        grant,
    output logic [SEC_STORE_ADDR_W-1:0] grant_addr,
    input  logic [     CODE_WORD_W-1:0] rdata,
    output logic                        idle,
    // chips out
    output logic                        has_chip,
    output logic                        chip,
    input  logic                        pop
);

  localparam int LAST_WORD = (SECONDARY_N - 1) / CODE_WORD_W;
  localparam int LAST_WORD_BITS = SECONDARY_N - LAST_WORD * CODE_WORD_W;
  localparam int REFILL_LEVEL = BUFFER_BITS - CODE_WORD_W;

  logic [PTR_W-1:0] fetch_ptr;
  logic [LEFT_W-1:0] left;
  logic [PTR_W-1:0] reload;
  logic [BUFFER_BITS-1:0] buffer;

  logic [OFFSET_W-1:0] offset;
  logic [SEC_STORE_ADDR_W-1:0] word;
  logic [COUNT_W-1:0] in_word;
  logic [COUNT_W-1:0] count;
  logic epoch_end;
  logic store_end;

  logic read_q;
  logic land_q;
  logic [OFFSET_W-1:0] read_offset;
  logic [COUNT_W-1:0] read_count;
  logic [OFFSET_W-1:0] land_offset;
  logic [COUNT_W-1:0] land_count;

  logic [CODE_WORD_W-1:0] land_bits;
  logic [HELD_W-1:0] held_after_pop;
  logic [BUFFER_BITS-1:0] buffer_after_pop;

  // Cut the read at the word, store or period end
  assign offset = fetch_ptr[OFFSET_W-1:0];
  assign word = fetch_ptr[PTR_W-1:OFFSET_W];
  assign in_word = (word == SEC_STORE_ADDR_W'(LAST_WORD)) ? COUNT_W'(LAST_WORD_BITS) - COUNT_W'(offset) :
      COUNT_W'(CODE_WORD_W) - COUNT_W'(offset);
  assign count = (LEFT_W'(in_word) < left) ? in_word : COUNT_W'(left);
  assign epoch_end = (LEFT_W'(count) == left);
  assign store_end = (word == SEC_STORE_ADDR_W'(LAST_WORD)) && (count == in_word);

  // Ask while the buffer can take a whole word and nothing is in flight
  assign want = enable && !read_q && !land_q && (held <= HELD_W'(REFILL_LEVEL));
  assign grant_addr = word;
  assign idle = !read_q && !land_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_ptr <= '0;
      left      <= '0;
      reload    <= '0;
    end else if (start) begin
      fetch_ptr <= start_ptr;
      left      <= start_left;
      reload    <= reload_ptr;
    end else if (grant) begin
      if (epoch_end) begin
        fetch_ptr <= reload;
        left      <= LEFT_W'(SECONDARY_LEN);
      end else begin
        fetch_ptr <= store_end ? '0 : fetch_ptr + PTR_W'(count);
        left      <= left - LEFT_W'(count);
      end
    end
  end

  // Follow the read to its data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      land_q <= 1'b0;
    end else begin
      read_q <= grant && !start;
      land_q <= read_q && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      read_offset <= offset;
      read_count  <= count;
    end
    if (read_q) begin
      land_offset <= read_offset;
      land_count  <= read_count;
    end
  end

  // Append the landed bits behind the ones still held
  assign land_bits = (rdata >> land_offset) & CODE_WORD_W'((33'd1 << land_count) - 33'd1);
  assign held_after_pop = held - HELD_W'(pop);
  assign buffer_after_pop = pop ? (buffer >> 1) : buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (start) begin
      held <= '0;
    end else begin
      held <= held_after_pop + (land_q ? HELD_W'(land_count) : '0);
    end
  end

  // Bits above the held count stay zero, so the landed bits are ORed in
  always_ff @(posedge clk) begin
    if (start) buffer <= '0;
    else if (land_q) buffer <= buffer_after_pop | (BUFFER_BITS'(land_bits) << held_after_pop);
    else buffer <= buffer_after_pop;
  end

  assign has_chip = (held != '0);
  assign chip = buffer[0];

endmodule
