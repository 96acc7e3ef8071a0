// Complex multiply lane of the matrix: a Q2.14 coefficient times a tone
//
// Every product sits in 16x16 multiplies of its own stage. A 32-bit tone part
// is split into a signed upper half and an unsigned lower half, and the two
// partial products are joined in the next stage, so the result is exact. The
// lane runs free, taking one operand pair per cycle and giving its product
// three cycles later.

module gmb_vec_matrix_cmul #(
    parameter  int unsigned PART_WIDTH   = 32,
    parameter  int unsigned COEF_WIDTH   = 16,
    localparam int unsigned ProductWidth = PART_WIDTH + COEF_WIDTH,
    localparam int unsigned ResultWidth  = ProductWidth + 1
) (
    input logic clk,

    input logic signed [PART_WIDTH-1:0] tone_re,
    input logic signed [PART_WIDTH-1:0] tone_im,
    input logic signed [COEF_WIDTH-1:0] coef_re,
    input logic signed [COEF_WIDTH-1:0] coef_im,

    output logic signed [ResultWidth-1:0] product_re,
    output logic signed [ResultWidth-1:0] product_im
);

  localparam int unsigned HalfWidth = 16;
  localparam bit Split = (PART_WIDTH > HalfWidth);
  localparam int unsigned UpperWidth = Split ? (PART_WIDTH - HalfWidth) : PART_WIDTH;
  localparam int unsigned UpperProductWidth = UpperWidth + COEF_WIDTH;
  localparam int unsigned LowerProductWidth = HalfWidth + 1 + COEF_WIDTH;

  // Real products in the order re*re, im*im, re*im, im*re of tone and coefficient
  localparam int unsigned Products = 4;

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

  for (genvar product = 0; product < Products; product++) begin : g_product
    if (Split) begin : g_split
      logic signed [UpperWidth-1:0] upper;
      logic signed [HalfWidth:0] lower;
      logic signed [UpperProductWidth-1:0] upper_product_s1;
      logic signed [LowerProductWidth-1:0] lower_product_s1;

      assign upper = tone_part[product][PART_WIDTH-1:HalfWidth];
      assign lower = $signed({1'b0, tone_part[product][HalfWidth-1:0]});

      // Partial products
      always_ff @(posedge clk) begin
        upper_product_s1 <= upper * coef_part[product];
        lower_product_s1 <= lower * coef_part[product];
      end

      // Join the halves
      always_ff @(posedge clk) begin
        product_s2[product] <= (ProductWidth'(upper_product_s1) <<< HalfWidth)
            + ProductWidth'(lower_product_s1);
      end
    end else begin : g_whole
      logic signed [ProductWidth-1:0] product_s1;

      always_ff @(posedge clk) begin
        product_s1 <= tone_part[product] * coef_part[product];
      end

      // Kept as a stage of its own so both directions have one latency
      always_ff @(posedge clk) begin
        product_s2[product] <= product_s1;
      end
    end
  end

  // Complex sum
  always_ff @(posedge clk) begin
    product_re <= ResultWidth'(product_s2[0]) - ResultWidth'(product_s2[1]);
    product_im <= ResultWidth'(product_s2[2]) + ResultWidth'(product_s2[3]);
  end

endmodule
