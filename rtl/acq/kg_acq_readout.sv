// Shadow chain readout

module kg_acq_readout
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int NUM_CELLS = 1024
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // partial closed at the tree root
    input  logic                               close_valid,
    input  logic                [ACQ_MS_W-1:0] close_ms,
    input  logic                               close_buffer,
    // drain command to the tree root
    output logic                               root_drain,
    // shadow of cell 0 and its drain at the leaf
    input  psum_t                              head,
    input  logic                               head_drain,
    // partial-sum writes
           kg_acq_psum_if.array                psum,
    output logic                               pass_written
);

  localparam int COUNT_W = $clog2(NUM_CELLS + 1);
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam logic [ACQ_MS_W-1:0] LAST_MS = ACQ_MS_W'(ACQ_MS_PER_SNAPSHOT - 1);

  logic [COUNT_W-1:0] drain_left;
  logic [ACQ_MS_W-1:0] drain_ms;
  logic drain_buffer;
  logic [CELL_W-1:0] out_hyp;
  logic out_last;

  // Drain one cell per cycle after each close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_left <= '0;
    end else if (close_valid) begin
      drain_left <= COUNT_W'(NUM_CELLS);
    end else if (drain_left != '0) begin
      drain_left <= drain_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid) begin
      drain_ms     <= close_ms;
      drain_buffer <= close_buffer;
    end
  end

  assign root_drain = (drain_left != '0);

  // Number the partials as they leave cell 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_hyp <= '0;
    end else if (head_drain) begin
      out_hyp <= (out_hyp == CELL_W'(NUM_CELLS - 1)) ? '0 : out_hyp + 1'b1;
    end
  end

  assign out_last = head_drain && (out_hyp == CELL_W'(NUM_CELLS - 1)) && (drain_ms == LAST_MS);

  // Write the partial and flag the end of the pass a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      psum.valid   <= 1'b0;
      pass_written <= 1'b0;
    end else begin
      psum.valid   <= head_drain;
      pass_written <= out_last;
    end
  end

  always_ff @(posedge clk) begin
    if (head_drain) begin
      psum.buffer <= drain_buffer;
      psum.ms     <= drain_ms;
      psum.hyp    <= HYP_W'(out_hyp);
      psum.data   <= head;
    end
  end

endmodule
