// Legendre fill sequencer

module kg_codegen_fill #(
    parameter  int N       = 10243,
    parameter  int WORDS   = 321,
    localparam int ADDR_W  = $clog2(WORDS),
    localparam int VALUE_W = $clog2(N),
    localparam int BIT_W   = 5
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              mem_read,
    output logic              mem_write,
    output logic              mem_clear,
    output logic [ADDR_W-1:0] mem_addr,
    output logic [ BIT_W-1:0] mem_bit,
    output logic              done
);

  localparam int HALF = (N - 1) / 2;

  typedef enum logic [1:0] {
    FILL_CLEAR = 2'd0,
    FILL_READ  = 2'd1,
    FILL_WRITE = 2'd2,
    FILL_DONE  = 2'd3
  } fill_state_e;

  fill_state_e state;
  logic [ADDR_W-1:0] clear_addr;
  logic [VALUE_W-1:0] square;
  logic [VALUE_W:0] odd;
  logic [VALUE_W-1:0] count;
  logic [VALUE_W:0] square_sum;
  logic [VALUE_W-1:0] square_next;

  // Step the square by 2x + 1, reducing once
  assign square_sum = {1'b0, square} + odd;
  assign square_next = (square_sum >= (VALUE_W + 1)'(N)) ? VALUE_W'(square_sum - (VALUE_W + 1)'(N)) :
      VALUE_W'(square_sum);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FILL_CLEAR;
      clear_addr <= '0;
      square     <= VALUE_W'(1);
      odd        <= (VALUE_W + 1)'(3);
      count      <= VALUE_W'(1);
    end else begin
      case (state)
        FILL_CLEAR: begin
          clear_addr <= clear_addr + 1'b1;
          if (clear_addr == ADDR_W'(WORDS - 1)) state <= FILL_READ;
        end
        FILL_READ: state <= FILL_WRITE;
        FILL_WRITE: begin
          square <= square_next;
          odd    <= odd + (VALUE_W + 1)'(2);
          count  <= count + 1'b1;
          state  <= (count == VALUE_W'(HALF)) ? FILL_DONE : FILL_READ;
        end
        default:   state <= FILL_DONE;
      endcase
    end
  end

  // Drive the store
  assign mem_read  = (state == FILL_READ);
  assign mem_write = (state == FILL_CLEAR) || (state == FILL_WRITE);
  assign mem_clear = (state == FILL_CLEAR);
  assign mem_addr  = (state == FILL_CLEAR) ? clear_addr : ADDR_W'(square >> BIT_W);
  assign mem_bit   = square[BIT_W-1:0];
  assign done      = (state == FILL_DONE);

endmodule
