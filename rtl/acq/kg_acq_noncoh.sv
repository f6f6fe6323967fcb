// Noncoherent sum memory

module kg_acq_noncoh
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   first_snapshot,
    input  logic                   last_snapshot,
    input  logic                   lower_valid,
    input  logic                   in_valid,
    input  logic                   in_flip,
    input  logic [            3:0] in_bin,
    input  logic [      HYP_W-1:0] in_hyp,
    input  logic [ACQ_POWER_W-1:0] in_power,
    output logic                   cand_valid,
    output logic [      HYP_W-1:0] cand_hyp,
    output logic [            3:0] cand_bin,
    output logic [ACQ_POWER_W-1:0] cand_sum,
    output logic [ACQ_POWER_W-1:0] cand_lower,
    output logic                   row_done,
    output logic [      HYP_W-1:0] row_done_hyp
);

  localparam int ROW_W = ACQ_FINE_BINS * ACQ_POWER_W;
  localparam logic [3:0] READ_BIN = 4'd2;
  localparam logic [3:0] EDGE_BIN = 4'd8;
  localparam logic [3:0] LAST_BIN = 4'd15;
  localparam logic [ACQ_POWER_W-1:0] POWER_MAX = '1;

  logic [ACQ_FINE_BINS-1:0][ACQ_POWER_W-1:0] row;
  logic [ACQ_FINE_BINS-1:0][ACQ_POWER_W-1:0] stored_row;
  logic [ACQ_POWER_W-1:0] stored_lower;
  logic [ACQ_POWER_W-1:0] old_sum;
  logic [ACQ_POWER_W:0] wide_sum;
  logic [ACQ_POWER_W-1:0] new_sum;
  logic read_now;
  logic write_now;
  logic edge_write;
  logic [HYP_W-1:0] write_hyp;
  logic [HYP_W-1:0] ram_addr;

  // Read the row while the as-is run passes
  assign read_now = in_valid && !in_flip && in_bin == READ_BIN;
  assign ram_addr = write_now ? write_hyp : in_hyp;

  kg_ram_1p #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_HYPOTHESES)
  ) u_sums (
      .clk  (clk),
      .en   (read_now || write_now),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(row),
      .rdata(stored_row)
  );

  // Edge bin of the previous tile, one word per hypothesis
  kg_ram_1p #(
      .WIDTH(ACQ_POWER_W),
      .DEPTH(NUM_HYPOTHESES)
  ) u_edges (
      .clk  (clk),
      .en   (read_now || (write_now && edge_write)),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(row[EDGE_BIN]),
      .rdata(stored_lower)
  );

  // Add the power, or start over on the first snapshot
  assign old_sum = stored_row[in_bin];
  assign wide_sum = {1'b0, old_sum} + {1'b0, in_power};
  assign new_sum  = first_snapshot ? in_power : (wide_sum[ACQ_POWER_W] ? POWER_MAX : wide_sum[ACQ_POWER_W-1:0]);

  always_ff @(posedge clk) begin
    if (in_valid && in_flip) begin
      row[in_bin] <= new_sum;
    end
  end

  // Write back after the last bin
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_now <= 1'b0;
    end else begin
      write_now <= in_valid && in_flip && in_bin == LAST_BIN;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_flip && in_bin == LAST_BIN) begin
      write_hyp  <= in_hyp;
      edge_write <= last_snapshot;
    end
  end

  assign row_done     = write_now;
  assign row_done_hyp = write_hyp;

  // Offer final sums to the tracker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else begin
      cand_valid <= in_valid && in_flip && last_snapshot;
    end
  end

  always_ff @(posedge clk) begin
    cand_hyp   <= in_hyp;
    cand_bin   <= in_bin;
    cand_sum   <= new_sum;
    cand_lower <= lower_valid ? stored_lower : '0;
  end

endmodule
