// Secondary sync hypothesis scoring

module kg_sec_sync_score
  import kg_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  logic [SYNC_MAX_SIGNS-1:0] window,
    input  logic [     SEC_IDX_W-1:0] in_offset,
    input  logic [SYNC_MAX_SIGNS-1:0] signs,
    input  logic [SYNC_MAX_SIGNS-1:0] mask,
    input  logic [  SYNC_COUNT_W-1:0] count,
    output logic                      busy,
    output logic [  SYNC_COUNT_W-1:0] best_score,
    output logic [  SYNC_COUNT_W-1:0] second_score,
    output logic [     SEC_IDX_W-1:0] best_offset,
    output logic                      best_polarity
);

  localparam int GROUP = 8;
  localparam int GROUPS = SYNC_MAX_SIGNS / GROUP;
  localparam int QUADS = GROUPS / 4;

  logic [SYNC_MAX_SIGNS-1:0] agree;
  logic [GROUPS-1:0][3:0] group_count;
  logic [QUADS-1:0][5:0] quad_count;
  logic [SYNC_COUNT_W-1:0] agree_count;
  logic [SYNC_COUNT_W-1:0] high_score;
  logic [SYNC_COUNT_W-1:0] low_score;
  logic high_polarity;
  logic [SEC_IDX_W-1:0] offset_1;
  logic [SEC_IDX_W-1:0] offset_2;
  logic [SEC_IDX_W-1:0] offset_3;
  logic [SEC_IDX_W-1:0] offset_4;
  logic valid_1;
  logic valid_2;
  logic valid_3;
  logic valid_4;

  function automatic logic [3:0] popcount8(input logic [GROUP-1:0] bits);
    logic [3:0] total;
    total = '0;
    for (int k = 0; k < GROUP; k++) total = total + 4'(bits[k]);
    return total;
  endfunction

  // A sign agrees when it is positive on chip 0 or negative on chip 1
  assign agree = (signs ^ window) & mask;

  // Count agreements in groups of eight
  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_count[group] <= popcount8(agree[group*GROUP+:GROUP]);
    end
    offset_1 <= in_offset;
  end

  // Add groups in fours
  always_ff @(posedge clk) begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_count[quad] <= 6'(group_count[4*quad]) + 6'(group_count[4*quad+1]) + 6'(group_count[4*quad+2]) +
          6'(group_count[4*quad+3]);
    end
    offset_2 <= offset_1;
  end

  // Total the window
  always_ff @(posedge clk) begin
    agree_count <= SYNC_COUNT_W'(quad_count[0]) + SYNC_COUNT_W'(quad_count[1]) + SYNC_COUNT_W'(quad_count[2]) +
        SYNC_COUNT_W'(quad_count[3]);
    offset_3 <= offset_2;
  end

  // Order the score and its inverse, the upright one first on a tie
  always_ff @(posedge clk) begin
    if (agree_count >= count - agree_count) begin
      high_score    <= agree_count;
      low_score     <= count - agree_count;
      high_polarity <= 1'b0;
    end else begin
      high_score    <= count - agree_count;
      low_score     <= agree_count;
      high_polarity <= 1'b1;
    end
    offset_4 <= offset_3;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
    end
  end

  assign busy = valid_1 || valid_2 || valid_3 || valid_4;

  // Keep the best and the runner-up, the earlier hypothesis on a tie
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      best_score    <= '0;
      second_score  <= '0;
      best_offset   <= '0;
      best_polarity <= 1'b0;
    end else if (valid_4) begin
      if (high_score > best_score) begin
        best_score    <= high_score;
        best_offset   <= offset_4;
        best_polarity <= high_polarity;
        second_score  <= (low_score > best_score) ? low_score : best_score;
      end else if (high_score > second_score) begin
        second_score <= high_score;
      end
    end
  end

endmodule
