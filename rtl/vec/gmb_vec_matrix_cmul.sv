// Complex multiply lane of the matrix: a Q2.14 coefficient times a tone
//
// The lane gives the four real products of a tone and a coefficient, two
// cycles after their operands, and leaves the complex sums to the datapath,
// which adds every term of a tone in carry-save form. A 32-bit tone part is
// split into a signed upper half and an unsigned lower half, so every multiply
// is 16x16 (17x16 for the lower half), and the halves are joined exactly in the
// second stage. The lane runs free, taking one operand pair per cycle.

module gmb_vec_matrix_cmul #(
    parameter  int unsigned PART_WIDTH   = 32,
    parameter  int unsigned COEF_WIDTH   = 16,
    localparam int unsigned ProductWidth = PART_WIDTH + COEF_WIDTH,
    localparam int unsigned Products     = 4
) (
    input logic clk,

    input logic signed [PART_WIDTH-1:0] tone_re,
    input logic signed [PART_WIDTH-1:0] tone_im,
    input logic signed [COEF_WIDTH-1:0] coef_re,
    input logic signed [COEF_WIDTH-1:0] coef_im,

    // Real products in the order re*re, im*im, im*re, re*im of tone and coefficient
    output logic [Products-1:0][ProductWidth-1:0] product
);

  localparam int unsigned HalfWidth = 16;
  localparam bit Split = (PART_WIDTH > HalfWidth);
  localparam int unsigned UpperWidth = Split ? (PART_WIDTH - HalfWidth) : PART_WIDTH;
  localparam int unsigned UpperProductWidth = UpperWidth + COEF_WIDTH;
  localparam int unsigned LowerProductWidth = HalfWidth + 1 + COEF_WIDTH;

  logic signed [  PART_WIDTH-1:0] tone_part [Products];
  logic signed [  COEF_WIDTH-1:0] coef_part [Products];
  logic signed [ProductWidth-1:0] product_s2[Products];

  assign tone_part[0] = tone_re;
  assign coef_part[0] = coef_re;
  assign tone_part[1] = tone_im;
  assign coef_part[1] = coef_im;
  assign tone_part[2] = tone_im;
  assign coef_part[2] = coef_re;
  assign tone_part[3] = tone_re;
  assign coef_part[3] = coef_im;

  for (genvar index = 0; index < Products; index++) begin : g_product
    if (Split) begin : g_split
      logic signed [UpperWidth-1:0] upper;
      logic signed [HalfWidth:0] lower;
      logic signed [UpperProductWidth-1:0] upper_product_s1;
      logic signed [LowerProductWidth-1:0] lower_product_s1;

      assign upper = tone_part[index][PART_WIDTH-1:HalfWidth];
      assign lower = $signed({1'b0, tone_part[index][HalfWidth-1:0]});

      // Partial products
      always_ff @(posedge clk) begin
        upper_product_s1 <= upper * coef_part[index];
        lower_product_s1 <= lower * coef_part[index];
      end

      // Join the halves
      always_ff @(posedge clk) begin
        product_s2[index] <= (ProductWidth'(upper_product_s1) <<< HalfWidth)
            + ProductWidth'(lower_product_s1);
      end
    end else begin : g_whole
      logic signed [ProductWidth-1:0] product_s1;

      always_ff @(posedge clk) begin
        product_s1 <= tone_part[index] * coef_part[index];
      end

      // Kept as a stage of its own so both directions have one latency
      always_ff @(posedge clk) begin
        product_s2[index] <= product_s1;
      end
    end

    assign product[index] = product_s2[index];
  end

endmodule
