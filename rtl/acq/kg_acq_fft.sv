// Streaming 16-point FFT

module kg_acq_fft #(
    parameter int DATA_W = 20,
    parameter int TAG_W  = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic signed [DATA_W-1:0] in_re,
    input  logic signed [DATA_W-1:0] in_im,
    input  logic        [       3:0] in_pos,
    input  logic                     in_valid,
    input  logic        [ TAG_W-1:0] in_tag,
    output logic signed [DATA_W-1:0] out_re,
    output logic signed [DATA_W-1:0] out_im,
    output logic        [       3:0] out_bin,
    output logic                     out_valid,
    output logic        [ TAG_W-1:0] out_tag
);

  localparam int STAGES = 4;

  // Stream between steps: butterfly outputs then twiddle outputs
  logic signed [DATA_W-1:0] fly_re[STAGES];
  logic signed [DATA_W-1:0] fly_im[STAGES];
  logic [3:0] fly_pos[STAGES];
  logic fly_valid[STAGES];
  logic [TAG_W-1:0] fly_tag[STAGES];
  logic signed [DATA_W-1:0] rot_re[STAGES];
  logic signed [DATA_W-1:0] rot_im[STAGES];
  logic [3:0] rot_pos[STAGES];
  logic rot_valid[STAGES];
  logic [TAG_W-1:0] rot_tag[STAGES];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int HALF = 8 >> stage;

    logic signed [DATA_W-1:0] stage_re;
    logic signed [DATA_W-1:0] stage_im;
    logic [3:0] stage_pos;
    logic stage_valid;
    logic [TAG_W-1:0] stage_tag;

    if (stage == 0) begin : g_first
      assign stage_re    = in_re;
      assign stage_im    = in_im;
      assign stage_pos   = in_pos;
      assign stage_valid = in_valid;
      assign stage_tag   = in_tag;
    end else begin : g_next
      assign stage_re    = rot_re[stage-1];
      assign stage_im    = rot_im[stage-1];
      assign stage_pos   = rot_pos[stage-1];
      assign stage_valid = rot_valid[stage-1];
      assign stage_tag   = rot_tag[stage-1];
    end

    kg_acq_fft_stage #(
        .HALF  (HALF),
        .DATA_W(DATA_W),
        .TAG_W (TAG_W)
    ) u_butterfly (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_re    (stage_re),
        .in_im    (stage_im),
        .in_pos   (stage_pos),
        .in_valid (stage_valid),
        .in_tag   (stage_tag),
        .out_re   (fly_re[stage]),
        .out_im   (fly_im[stage]),
        .out_pos  (fly_pos[stage]),
        .out_valid(fly_valid[stage]),
        .out_tag  (fly_tag[stage])
    );

    if (HALF > 1) begin : g_rotate
      kg_acq_fft_twiddle #(
          .HALF  (HALF),
          .DATA_W(DATA_W),
          .TAG_W (TAG_W)
      ) u_twiddle (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_re    (fly_re[stage]),
          .in_im    (fly_im[stage]),
          .in_pos   (fly_pos[stage]),
          .in_valid (fly_valid[stage]),
          .in_tag   (fly_tag[stage]),
          .out_re   (rot_re[stage]),
          .out_im   (rot_im[stage]),
          .out_pos  (rot_pos[stage]),
          .out_valid(rot_valid[stage]),
          .out_tag  (rot_tag[stage])
      );
    end else begin : g_last
      assign rot_re[stage]    = fly_re[stage];
      assign rot_im[stage]    = fly_im[stage];
      assign rot_pos[stage]   = fly_pos[stage];
      assign rot_valid[stage] = fly_valid[stage];
      assign rot_tag[stage]   = fly_tag[stage];
    end
  end

  // Output order is bit-reversed
  assign out_re    = rot_re[STAGES-1];
  assign out_im    = rot_im[STAGES-1];
  assign out_bin   = {<<{rot_pos[STAGES-1]}};
  assign out_valid = rot_valid[STAGES-1];
  assign out_tag   = rot_tag[STAGES-1];

endmodule
