// Pipelined vectoring CORDIC

module kg_loop_cordic #(
    parameter  int IN_W    = 32,
    parameter  int TAG_W   = 2,
    localparam int ANGLE_W = 16,
    localparam int MAG_W = IN_W + 2,
    localparam int FINE_W = IN_W + 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      in_valid,
    input  logic        [  TAG_W-1:0] in_tag,
    input  logic signed [   IN_W-1:0] in_i,
    input  logic signed [   IN_W-1:0] in_q,
    output logic                      out_valid,
    output logic        [  TAG_W-1:0] out_tag,
    output logic        [ANGLE_W-1:0] out_angle,
    output logic        [  MAG_W-1:0] out_mag,
    output logic        [ FINE_W-1:0] out_mag_fine
);

  localparam int ITERATIONS = 18;
  localparam int GUARD_W = 6;
  localparam int XY_W = IN_W + GUARD_W + 4;
  localparam int Z_W = 20;
  localparam int LOW_W = XY_W / 2;
  localparam int HIGH_W = XY_W - LOW_W;
  localparam int WAYS = 4;
  localparam logic [WAYS-1:0] SUBTRACT = 4'b0110;

  // Arctangent of 2^-i in 2^-20 cycle
  localparam logic [Z_W-1:0] ATAN_TABLE[ITERATIONS] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5,
      20'd3,
      20'd1
  };

  logic signed [XY_W-1:0] x[ITERATIONS+1];
  logic signed [XY_W-1:0] y[ITERATIONS+1];
  logic [Z_W-1:0] z[ITERATIONS+1];
  logic [ITERATIONS+1:0] valid;
  logic [TAG_W-1:0] tag[ITERATIONS+1];

  // Track valid tokens
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (enable) begin
      valid <= {valid[ITERATIONS:0], in_valid};
    end
  end

  // Rotate the left half plane by half a cycle
  always_ff @(posedge clk) begin
    if (enable) begin
      tag[0] <= in_tag;
      if (in_i < 0) begin
        x[0] <= -(XY_W'(in_i) <<< GUARD_W);
        y[0] <= -(XY_W'(in_q) <<< GUARD_W);
        z[0] <= Z_W'(1) << (Z_W - 1);
      end else begin
        x[0] <= XY_W'(in_i) <<< GUARD_W;
        y[0] <= XY_W'(in_q) <<< GUARD_W;
        z[0] <= '0;
      end
    end
  end

  // Drive y to zero
  // Both directions are summed before the sign of y chooses, so the sign's wide fan-out stays off the adders.
  // The sums are kept as wires, because synthesis otherwise folds the choice into one adder whose operand the
  // sign steers, which puts the fan-out back in front of the carry chain.
  for (genvar stage = 0; stage < ITERATIONS; stage++) begin : g_stage
    (* keep *) logic signed [XY_W-1:0] x_down;
    (* keep *) logic signed [XY_W-1:0] x_up;
    (* keep *) logic signed [XY_W-1:0] y_down;
    (* keep *) logic signed [XY_W-1:0] y_up;
    logic [Z_W-1:0] z_down;
    logic [Z_W-1:0] z_up;
    logic [XY_W-1:0] base[WAYS];
    logic [XY_W-1:0] operand[WAYS];
    logic [XY_W-1:0] sum[WAYS];

    logic signed [XY_W-1:0] x_shift;
    logic signed [XY_W-1:0] y_shift;

    // Order the sums as x down, y down, x up and y up, with a subtrahend inverted
    assign x_shift    = x[stage] >>> stage;
    assign y_shift    = y[stage] >>> stage;
    assign base[0]    = x[stage];
    assign operand[0] = y_shift;
    assign base[1]    = y[stage];
    assign operand[1] = ~x_shift;
    assign base[2]    = x[stage];
    assign operand[2] = ~y_shift;
    assign base[3]    = y[stage];
    assign operand[3] = x_shift;

    // Add in two halves, with both upper sums ready before the lower carry
    // The upper sums are kept apart, or synthesis joins them into one adder behind the lower carry and the
    // carry chain runs the full width again.
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      (* keep *) logic [LOW_W:0] low;
      (* keep *) logic [HIGH_W-1:0] high_plain;
      (* keep *) logic [HIGH_W-1:0] high_carry;

      assign low = {1'b0, base[way][LOW_W-1:0]} + {1'b0, operand[way][LOW_W-1:0]} + (LOW_W + 1)'(SUBTRACT[way]);
      assign high_plain = base[way][XY_W-1:LOW_W] + operand[way][XY_W-1:LOW_W];
      assign high_carry = base[way][XY_W-1:LOW_W] + operand[way][XY_W-1:LOW_W] + 1'b1;
      assign sum[way] = {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};
    end

    assign x_down = sum[0];
    assign y_down = sum[1];
    assign x_up   = sum[2];
    assign y_up   = sum[3];
    assign z_down = z[stage] + ATAN_TABLE[stage];
    assign z_up   = z[stage] - ATAN_TABLE[stage];

    always_ff @(posedge clk) begin
      if (enable) begin
        tag[stage+1] <= tag[stage];
        if (y[stage] >= 0) begin
          x[stage+1] <= x_down;
          y[stage+1] <= y_down;
          z[stage+1] <= z_down;
        end else begin
          x[stage+1] <= x_up;
          y[stage+1] <= y_up;
          z[stage+1] <= z_up;
        end
      end
    end
  end

  // Round angle and drop guard bits
  logic [ANGLE_W-1:0] angle_rounded;
  assign angle_rounded = ANGLE_W'((z[ITERATIONS] + Z_W'(1 << (Z_W - ANGLE_W - 1))) >> (Z_W - ANGLE_W));

  always_ff @(posedge clk) begin
    if (enable) begin
      out_tag <= tag[ITERATIONS];
      out_angle <= angle_rounded;
      out_mag <= MAG_W'(x[ITERATIONS] >>> GUARD_W);
      out_mag_fine <= FINE_W'(x[ITERATIONS]);
    end
  end

  assign out_valid = valid[ITERATIONS+1];

endmodule
