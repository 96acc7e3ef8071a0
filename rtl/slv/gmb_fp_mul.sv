// binary32 multiplier, round to nearest even, subnormals flushed
//
// The 24 x 24 significand product is built from four 12 x 12 partial products
// in the first stage, summed in the second, normalized and rounded in the
// third and checked for range in the fourth.

module gmb_fp_mul
  import gmb_slv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  fp_t  in_a,
    input  fp_t  in_b,
    output logic out_valid,
    output fp_t  out_result
);

  localparam int unsigned Latency = 4;
  localparam int unsigned HalfWidth = FpMantWidth / 2;
  localparam int unsigned PartialWidth = 2 * HalfWidth;
  localparam int unsigned ProductWidth = 2 * FpMantWidth;
  localparam logic signed [FpExpCalcWidth-1:0] Bias = FpExpCalcWidth'(FpBias);

  typedef struct packed {
    logic active;
    fp_t  value;
  } special_t;

  logic        [     Latency-1:0] valid_q;

  // Partial products
  fp_fields_t                     a_fields;
  fp_fields_t                     b_fields;
  fp_class_t                      a_class;
  fp_class_t                      b_class;
  logic        [ FpMantWidth-1:0] a_mant;
  logic        [ FpMantWidth-1:0] b_mant;
  logic                           product_sign;
  special_t                       special_s0;

  special_t                       special_s1_q;
  logic                           sign_s1_q;
  fp_exp_t                        exp_s1_q;
  logic        [PartialWidth-1:0] high_high_s1_q;
  logic        [PartialWidth-1:0] high_low_s1_q;
  logic        [PartialWidth-1:0] low_high_s1_q;
  logic        [PartialWidth-1:0] low_low_s1_q;

  // Sum
  special_t                       special_s2_q;
  logic                           sign_s2_q;
  fp_exp_t                        exp_s2_q;
  logic        [ProductWidth-1:0] product_s2_q;

  // Normalize and round
  logic        [ FpMantWidth-1:0] norm_mant;
  logic                           guard;
  logic                           sticky;
  fp_exp_t                        norm_exp;
  fp_rounded_t                    rounded;
  special_t                       special_s3_q;
  logic                           sign_s3_q;
  fp_exp_t                        exp_s3_q;
  logic        [ FpFracWidth-1:0] fraction_s3_q;

  // Pack
  fp_t                            packed_result;
  fp_t                            result_q;

  assign a_fields = in_a;
  assign b_fields = in_b;
  assign a_class = fp_classify(in_a[FpWidth-2:0]);
  assign b_class = fp_classify(in_b[FpWidth-2:0]);
  // A zero or subnormal operand takes the special path, whose result replaces
  // the product, so the significands skip the flush. A gate here would fan out
  // to every partial product in front of the multipliers.
  assign a_mant = {1'b1, a_fields.fraction};
  assign b_mant = {1'b1, b_fields.fraction};
  assign product_sign = a_fields.sign ^ b_fields.sign;

  always_comb begin
    special_s0 = '{active: 1'b0, value: '0};
    if (a_class.is_nan || b_class.is_nan || (a_class.is_inf && b_class.is_zero)
        || (a_class.is_zero && b_class.is_inf)) begin
      special_s0 = '{active: 1'b1, value: FpQuietNan};
    end else if (a_class.is_inf || b_class.is_inf) begin
      special_s0 = '{active: 1'b1, value: {product_sign, FpExpMax, FpFracWidth'(0)}};
    end else if (a_class.is_zero || b_class.is_zero) begin
      special_s0 = '{active: 1'b1, value: {product_sign, (FpWidth - 1)'(0)}};
    end
  end

  // 12 x 12 partial products
  always_ff @(posedge clk) begin
    if (in_valid) begin
      special_s1_q   <= special_s0;
      sign_s1_q      <= product_sign;
      exp_s1_q       <= fp_exp_t'(a_fields.exponent) + fp_exp_t'(b_fields.exponent) - Bias;
      high_high_s1_q <= a_mant[FpMantWidth-1:HalfWidth] * b_mant[FpMantWidth-1:HalfWidth];
      high_low_s1_q  <= a_mant[FpMantWidth-1:HalfWidth] * b_mant[HalfWidth-1:0];
      low_high_s1_q  <= a_mant[HalfWidth-1:0] * b_mant[FpMantWidth-1:HalfWidth];
      low_low_s1_q   <= a_mant[HalfWidth-1:0] * b_mant[HalfWidth-1:0];
    end
  end

  // Sum of the partial products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      special_s2_q <= special_s1_q;
      sign_s2_q <= sign_s1_q;
      exp_s2_q <= exp_s1_q;
      product_s2_q <= (ProductWidth'(high_high_s1_q) << PartialWidth)
          + (ProductWidth'(high_low_s1_q) << HalfWidth)
          + (ProductWidth'(low_high_s1_q) << HalfWidth) + ProductWidth'(low_low_s1_q);
    end
  end

  // Normalize and round
  always_comb begin
    if (product_s2_q[ProductWidth-1]) begin
      norm_mant = product_s2_q[ProductWidth-1-:FpMantWidth];
      guard     = product_s2_q[FpMantWidth-1];
      sticky    = |product_s2_q[FpMantWidth-2:0];
      norm_exp  = exp_s2_q + fp_exp_t'(1);
    end else begin
      norm_mant = product_s2_q[ProductWidth-2-:FpMantWidth];
      guard     = product_s2_q[FpMantWidth-2];
      sticky    = |product_s2_q[FpMantWidth-3:0];
      norm_exp  = exp_s2_q;
    end
  end

  assign rounded = fp_round(norm_exp, norm_mant, guard, sticky);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      special_s3_q  <= special_s2_q;
      sign_s3_q     <= sign_s2_q;
      exp_s3_q      <= rounded.exponent;
      fraction_s3_q <= rounded.fraction;
    end
  end

  // Range and pack
  always_comb begin
    if (special_s3_q.active) begin
      packed_result = special_s3_q.value;
    end else begin
      packed_result = fp_pack(sign_s3_q, {exp_s3_q, fraction_s3_q});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      result_q <= packed_result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  assign out_valid  = valid_q[Latency-1];
  assign out_result = result_q;

endmodule
