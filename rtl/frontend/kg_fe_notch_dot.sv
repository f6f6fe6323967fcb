// Notch dot-product multiplier pair

module kg_fe_notch_dot
  import kg_pkg::*;
  import kg_fe_notch_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  notch_issue_t                         issue_tag,
    input  notch_operands_t                      operands,
    // Sections whose predictions read zero, for a fixed zero outside the circle
    input  logic            [NOTCH_SECTIONS-1:0] zero_prediction,
    output notch_dot_t                           result
);

  localparam int PRODUCT_W = 2 * NOTCH_OPERAND_W;
  localparam notch_dot_t ROUND = notch_dot_t'(1) <<< (NOTCH_Z_FRAC - 1);

  notch_operands_t                 operands_q;
  logic signed     [PRODUCT_W-1:0] product_0;
  logic signed     [PRODUCT_W-1:0] product_1;
  logic                            subtract;
  notch_issue_t                    operand_tag;
  notch_issue_t                    product_tag;
  notch_dot_t                      bias;
  logic                            prediction;
  logic                            cleared;

  // Register the selected operands
  always_ff @(posedge clk) operands_q <= operands;

  // Multiply
  always_ff @(posedge clk) begin
    product_0 <= operands_q.a0 * operands_q.b0;
    product_1 <= operands_q.a1 * operands_q.b1;
    subtract  <= operands_q.subtract;
  end

  // Sum, rounding the predictions to the z scale
  assign prediction = product_tag.valid && (product_tag.op == OP_P_I || product_tag.op == OP_P_Q);
  assign bias = prediction ? ROUND : notch_dot_t'(0);

  always_comb begin
    cleared = 1'b0;
    for (int section = 0; section < NOTCH_SECTIONS; section++) begin
      if (product_tag.section == NOTCH_SECTION_W'(section))
        cleared = prediction && zero_prediction[section];
    end
  end

  always_ff @(posedge clk) begin
    if (cleared) result <= '0;
    else if (subtract) result <= NOTCH_DOT_W'(product_0) - NOTCH_DOT_W'(product_1) + bias;
    else result <= NOTCH_DOT_W'(product_0) + NOTCH_DOT_W'(product_1) + bias;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_tag <= '0;
      product_tag <= '0;
    end else begin
      operand_tag <= issue_tag;
      product_tag <= operand_tag;
    end
  end

endmodule
