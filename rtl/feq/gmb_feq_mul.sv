// Exact signed product built from two 17x18 partial products
//
// The wide operand is cut into a signed high part and an unsigned 16-bit low
// part. Tones arrive at most every second cycle, so one multiplier takes the
// low part in the first cycle and the high part in the second, and a third
// stage adds the shifted partials. The product appears four cycles after start.
// Each partial is kept as two pieces, one per half of the narrow operand, so
// that no stage carries across all 35 bits of a partial. The low partial's
// pieces are added while the high partial is formed.

module gmb_feq_mul #(
    parameter int unsigned A_WIDTH = 32,
    parameter int unsigned B_WIDTH = 18
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       mul_start,
    input  logic [        A_WIDTH-1:0] mul_a,
    input  logic [        B_WIDTH-1:0] mul_b,
    output logic [A_WIDTH+B_WIDTH-1:0] mul_product
);

  localparam int unsigned LowWidth = 16;
  localparam int unsigned HighWidth = A_WIDTH - LowWidth;
  localparam int unsigned OperandWidth = LowWidth + 1;
  localparam int unsigned ProductWidth = A_WIDTH + B_WIDTH;
  localparam int unsigned CoefLowWidth = B_WIDTH / 2;
  localparam int unsigned PieceWidth = OperandWidth + CoefLowWidth + 1;
  localparam int unsigned PartialWidth = OperandWidth + B_WIDTH;
  localparam int unsigned UpperWidth = ProductWidth - LowWidth;

  logic                           step_high_q;
  logic                           step_add_q;
  logic                           step_done_q;
  logic signed [OperandWidth-1:0] operand_q;
  logic signed [     B_WIDTH-1:0] coef_q;
  logic signed [   HighWidth-1:0] high_hold_q;
  logic signed [  PieceWidth-1:0] partial_low_q;
  logic signed [  PieceWidth-1:0] partial_high_q;
  logic signed [PartialWidth-1:0] low_partial_q;
  logic signed [ProductWidth-1:0] product_q;

  // Step flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_high_q <= 1'b0;
      step_add_q  <= 1'b0;
      step_done_q <= 1'b0;
    end else begin
      step_high_q <= mul_start;
      step_add_q  <= step_high_q;
      step_done_q <= step_add_q;
    end
  end

  // Operands, low part first
  always_ff @(posedge clk) begin
    if (mul_start) begin
      operand_q   <= $signed({1'b0, mul_a[LowWidth-1:0]});
      coef_q      <= $signed(mul_b);
      high_hold_q <= $signed(mul_a[A_WIDTH-1:LowWidth]);
    end else if (step_high_q) begin
      operand_q <= OperandWidth'(high_hold_q);
    end
  end

  // Partial products, low and high half of the coefficient apart
  always_ff @(posedge clk) begin
    if (step_high_q || step_add_q) begin
      partial_low_q  <= PieceWidth'(operand_q * $signed({1'b0, coef_q[CoefLowWidth-1:0]}));
      partial_high_q <= PieceWidth'(operand_q * $signed(coef_q[B_WIDTH-1:CoefLowWidth]));
    end
  end

  always_ff @(posedge clk) begin
    if (step_add_q) begin
      low_partial_q <= PartialWidth'(partial_low_q) + (PartialWidth'(partial_high_q) <<< CoefLowWidth);
    end
  end

  // Sum, with the low partial's bottom 16 bits passed through
  always_ff @(posedge clk) begin
    if (step_done_q) begin
      product_q[LowWidth-1:0] <= low_partial_q[LowWidth-1:0];
      product_q[ProductWidth-1:LowWidth] <= (UpperWidth'(partial_high_q) <<< CoefLowWidth) +
          UpperWidth'(partial_low_q) + UpperWidth'(low_partial_q >>> LowWidth);
    end
  end

  assign mul_product = product_q;

endmodule
