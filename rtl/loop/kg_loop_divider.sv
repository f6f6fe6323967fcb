// Pipelined shift-subtract divider

module kg_loop_divider #(
    parameter  int NUM_W  = 35,
    parameter  int DEN_W  = 35,
    localparam int QUOT_W = 16,
    localparam int FRAC_W = QUOT_W - 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic                     in_valid,
    input  logic signed [ NUM_W-1:0] in_num,
    input  logic        [ DEN_W-1:0] in_den,
    output logic                     out_valid,
    output logic signed [QUOT_W-1:0] out_quotient
);

  localparam int REM_W = DEN_W + 2;
  localparam logic [QUOT_W-1:0] QUOT_MAX = {1'b0, {FRAC_W{1'b1}}};

  logic [REM_W-1:0] remainder[QUOT_W+1];
  logic [REM_W-1:0] divisor[QUOT_W+1];
  logic [QUOT_W-1:0] quotient[QUOT_W+1];
  logic negative[QUOT_W+1];
  logic den_zero[QUOT_W+1];
  logic [QUOT_W+1:0] valid;
  logic [NUM_W-1:0] num_abs;

  assign num_abs = in_num[NUM_W-1] ? NUM_W'(-in_num) : NUM_W'(in_num);

  // Track valid tokens
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (enable) begin
      valid <= {valid[QUOT_W:0], in_valid};
    end
  end

  // Split sign and magnitude
  always_ff @(posedge clk) begin
    if (enable) begin
      remainder[0] <= REM_W'(num_abs);
      divisor[0]   <= REM_W'(in_den);
      quotient[0]  <= '0;
      negative[0]  <= in_num[NUM_W-1];
      den_zero[0]  <= in_den == '0;
    end
  end

  // One quotient bit per stage, most significant first
  for (genvar stage = 0; stage < QUOT_W; stage++) begin : g_stage
    logic [REM_W-1:0] trial;
    assign trial = (stage == 0) ? remainder[stage] : remainder[stage] << 1;

    always_ff @(posedge clk) begin
      if (enable) begin
        divisor[stage+1]  <= divisor[stage];
        negative[stage+1] <= negative[stage];
        den_zero[stage+1] <= den_zero[stage];
        if (trial >= divisor[stage]) begin
          remainder[stage+1] <= trial - divisor[stage];
          quotient[stage+1]  <= quotient[stage] | (QUOT_W'(1) << (QUOT_W - 1 - stage));
        end else begin
          remainder[stage+1] <= trial;
          quotient[stage+1]  <= quotient[stage];
        end
      end
    end
  end

  // Clamp to just under one and restore sign
  logic [QUOT_W-1:0] clamped;
  assign clamped = quotient[QUOT_W][QUOT_W-1] ? QUOT_MAX : quotient[QUOT_W];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (den_zero[QUOT_W]) begin
        out_quotient <= '0;
      end else begin
        out_quotient <= negative[QUOT_W] ? -$signed(clamped) : $signed(clamped);
      end
    end
  end

  assign out_valid = valid[QUOT_W+1];

endmodule
