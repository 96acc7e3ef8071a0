// binary32 adder, round to nearest even, subnormals flushed
//
// Four stages: swap and align, add, normalize, round and pack. The operand of
// larger magnitude goes first, so an effective subtraction never goes below
// zero and the result takes that operand's sign. A subtraction is an addition
// with the sign of in_b flipped by the caller.

module gmb_fp_add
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
  localparam int unsigned ExtraBits = 3;
  localparam int unsigned AlignWidth = FpMantWidth + ExtraBits;
  localparam int unsigned SumWidth = AlignWidth + 1;

  // Result decided without arithmetic (NaN, infinity, both zero)
  typedef struct packed {
    logic active;
    fp_t  value;
  } special_t;

  logic        [         Latency-1:0] valid_q;

  // Align stage
  fp_fields_t                         a_fields;
  fp_fields_t                         b_fields;
  fp_class_t                          a_class;
  fp_class_t                          b_class;
  logic                               swap;
  logic                               big_sign;
  logic        [      FpExpWidth-1:0] big_exponent;
  logic        [     FpMantWidth-1:0] big_mant;
  logic        [     FpMantWidth-1:0] a_mant;
  logic        [     FpMantWidth-1:0] b_mant;
  logic        [      AlignWidth-1:0] a_shifted;
  logic        [      AlignWidth-1:0] b_shifted;
  logic                               a_sticky;
  logic                               b_sticky;
  logic        [      FpExpWidth-1:0] exp_diff;
  logic        [      AlignWidth-1:0] small_shifted;
  logic                               small_sticky;
  special_t                           special_s0;

  special_t                           special_s1_q;
  logic                               sign_s1_q;
  logic                               subtract_s1_q;
  logic        [      FpExpWidth-1:0] exp_s1_q;
  logic        [      AlignWidth-1:0] big_s1_q;
  logic        [      AlignWidth-1:0] small_s1_q;

  // Add stage
  special_t                           special_s2_q;
  logic                               sign_s2_q;
  logic        [      FpExpWidth-1:0] exp_s2_q;
  logic        [        SumWidth-1:0] sum_s2_q;

  // Normalize stage
  logic        [FpNormCountWidth-1:0] leading_zeros;
  logic        [      AlignWidth-1:0] norm_mant;
  fp_exp_t                            norm_exp;
  special_t                           special_s3_q;
  logic                               sign_s3_q;
  logic                               zero_s3_q;
  fp_exp_t                            exp_s3_q;
  logic        [      AlignWidth-1:0] mant_s3_q;

  // Round stage
  fp_rounded_t                        rounded;
  fp_t                                packed_result;
  fp_t                                result_q;

  // Unpack and order by magnitude
  // Both significands are aligned by the exponent difference while the
  // magnitudes are compared, and the compare only picks one at the end. This
  // keeps the 31-bit compare out of the shifter's path. The alignment is right
  // for whichever operand the compare calls small, because that one never has
  // the larger exponent.
  assign a_fields = in_a;
  assign b_fields = in_b;
  assign a_class = fp_classify(in_a[FpWidth-2:0]);
  assign b_class = fp_classify(in_b[FpWidth-2:0]);
  assign a_mant = (a_fields.exponent == '0) ? '0 : {1'b1, a_fields.fraction};
  assign b_mant = (b_fields.exponent == '0) ? '0 : {1'b1, b_fields.fraction};
  assign exp_diff = (a_fields.exponent >= b_fields.exponent)
      ? a_fields.exponent - b_fields.exponent : b_fields.exponent - a_fields.exponent;

  always_comb begin
    if (exp_diff >= FpExpWidth'(AlignWidth)) begin
      a_shifted = '0;
      b_shifted = '0;
      a_sticky  = |a_mant;
      b_sticky  = |b_mant;
    end else begin
      a_shifted = {a_mant, ExtraBits'(0)} >> exp_diff;
      b_shifted = {b_mant, ExtraBits'(0)} >> exp_diff;
      a_sticky  = |({a_mant, ExtraBits'(0)} & ~({AlignWidth{1'b1}} << exp_diff));
      b_sticky  = |({b_mant, ExtraBits'(0)} & ~({AlignWidth{1'b1}} << exp_diff));
    end
  end

  assign swap = (in_b[FpWidth-2:0] > in_a[FpWidth-2:0]);
  assign big_sign = swap ? b_fields.sign : a_fields.sign;
  assign big_exponent = swap ? b_fields.exponent : a_fields.exponent;
  assign big_mant = swap ? b_mant : a_mant;
  assign small_shifted = swap ? a_shifted : b_shifted;
  assign small_sticky = swap ? a_sticky : b_sticky;

  always_comb begin
    special_s0 = '{active: 1'b0, value: '0};
    if (a_class.is_nan || b_class.is_nan
        || (a_class.is_inf && b_class.is_inf && (a_fields.sign != b_fields.sign))) begin
      special_s0 = '{active: 1'b1, value: FpQuietNan};
    end else if (a_class.is_inf) begin
      special_s0 = '{active: 1'b1, value: {a_fields.sign, FpExpMax, FpFracWidth'(0)}};
    end else if (b_class.is_inf) begin
      special_s0 = '{active: 1'b1, value: {b_fields.sign, FpExpMax, FpFracWidth'(0)}};
    end else if (a_class.is_zero && b_class.is_zero) begin
      special_s0 = '{active: 1'b1, value: {a_fields.sign & b_fields.sign, (FpWidth - 1)'(0)}};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      special_s1_q  <= special_s0;
      sign_s1_q     <= big_sign;
      subtract_s1_q <= a_fields.sign ^ b_fields.sign;
      exp_s1_q      <= big_exponent;
      big_s1_q      <= {big_mant, ExtraBits'(0)};
      small_s1_q    <= {small_shifted[AlignWidth-1:1], small_shifted[0] | small_sticky};
    end
  end

  // Add
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      special_s2_q <= special_s1_q;
      sign_s2_q    <= sign_s1_q;
      exp_s2_q     <= exp_s1_q;
      if (subtract_s1_q) begin
        sum_s2_q <= {1'b0, big_s1_q} - {1'b0, small_s1_q};
      end else begin
        sum_s2_q <= {1'b0, big_s1_q} + {1'b0, small_s1_q};
      end
    end
  end

  // Normalize
  // A zero sum counts past the sum's width, which only the zero flag sees
  assign leading_zeros = fp_leading_zeros(
      {sum_s2_q[AlignWidth-1:0], (FpNormWidth - AlignWidth)'(0)}
  );

  always_comb begin
    if (sum_s2_q[SumWidth-1]) begin
      norm_mant = {sum_s2_q[SumWidth-1:2], sum_s2_q[1] | sum_s2_q[0]};
      norm_exp  = fp_exp_t'(exp_s2_q) + fp_exp_t'(1);
    end else begin
      norm_mant = sum_s2_q[AlignWidth-1:0] << leading_zeros;
      norm_exp  = fp_exp_t'(exp_s2_q) - fp_exp_t'(leading_zeros);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      special_s3_q <= special_s2_q;
      sign_s3_q    <= sign_s2_q;
      zero_s3_q    <= (sum_s2_q == '0);
      exp_s3_q     <= norm_exp;
      mant_s3_q    <= norm_mant;
    end
  end

  // Round and pack
  assign rounded = fp_round(
      exp_s3_q, mant_s3_q[AlignWidth-1:ExtraBits], mant_s3_q[ExtraBits-1], |mant_s3_q[ExtraBits-2:0]
  );

  always_comb begin
    if (special_s3_q.active) begin
      packed_result = special_s3_q.value;
    end else if (zero_s3_q) begin
      packed_result = '0;
    end else begin
      packed_result = fp_pack(sign_s3_q, rounded);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      result_q <= packed_result;
    end
  end

  // Valid chain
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
