// binary32 divider, correctly rounded, subnormals flushed
//
// A radix-2 restoring recurrence, one quotient bit per stage. The dividend
// significand is doubled when it is below the divisor's, so the quotient
// always lies in [1, 2) and 25 bits give the result and its guard bit. The
// final remainder supplies the sticky bit.

module gmb_fp_div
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

  localparam int unsigned QuotientBits = FpMantWidth + 1;
  localparam int unsigned Latency = QuotientBits + 2;
  localparam int unsigned RemWidth = FpMantWidth + 2;
  localparam logic signed [FpExpCalcWidth-1:0] Bias = FpExpCalcWidth'(FpBias);

  typedef struct packed {
    logic active;
    fp_t  value;
  } special_t;

  // State carried through the recurrence
  typedef struct packed {
    special_t                special;
    logic                    sign;
    fp_exp_t                 exponent;
    logic [FpMantWidth-1:0]  divisor;
    logic [RemWidth-1:0]     remainder;
    logic [QuotientBits-1:0] quotient;
  } step_t;

  logic        [     Latency-1:0] valid_q;

  fp_fields_t                     a_fields;
  fp_fields_t                     b_fields;
  fp_class_t                      a_class;
  fp_class_t                      b_class;
  logic        [ FpMantWidth-1:0] a_mant;
  logic        [ FpMantWidth-1:0] b_mant;
  logic                           quotient_sign;
  logic                           pre_shift;
  special_t                       special_s0;

  step_t                          step_q         [QuotientBits+1];
  step_t                          step_next      [QuotientBits+1];

  // Round and pack
  special_t                       last_special;
  logic                           last_sign;
  fp_exp_t                        last_exp;
  logic        [    RemWidth-1:0] last_remainder;
  logic        [QuotientBits-1:0] last_quotient;
  fp_rounded_t                    rounded;
  fp_t                            packed_result;
  fp_t                            result_q;

  assign a_fields = in_a;
  assign b_fields = in_b;
  assign a_class = fp_classify(in_a[FpWidth-2:0]);
  assign b_class = fp_classify(in_b[FpWidth-2:0]);
  assign a_mant = {1'b1, a_fields.fraction};
  assign b_mant = {1'b1, b_fields.fraction};
  assign quotient_sign = a_fields.sign ^ b_fields.sign;
  assign pre_shift = (a_mant < b_mant);

  always_comb begin
    special_s0 = '{active: 1'b0, value: '0};
    if (a_class.is_nan || b_class.is_nan || (a_class.is_zero && b_class.is_zero)
        || (a_class.is_inf && b_class.is_inf)) begin
      special_s0 = '{active: 1'b1, value: FpQuietNan};
    end else if (a_class.is_inf || b_class.is_zero) begin
      special_s0 = '{active: 1'b1, value: {quotient_sign, FpExpMax, FpFracWidth'(0)}};
    end else if (a_class.is_zero || b_class.is_inf) begin
      special_s0 = '{active: 1'b1, value: {quotient_sign, (FpWidth - 1)'(0)}};
    end
  end

  // Operands, then one quotient bit per stage
  always_comb begin
    step_next[0].special = special_s0;
    step_next[0].sign = quotient_sign;
    step_next[0].exponent = fp_exp_t'(a_fields.exponent) - fp_exp_t'(b_fields.exponent)
        + Bias - fp_exp_t'(pre_shift);
    step_next[0].divisor = b_mant;
    step_next[0].remainder = pre_shift ? {1'b0, a_mant, 1'b0} : {2'b00, a_mant};
    step_next[0].quotient = '0;

    for (int stage = 1; stage <= QuotientBits; stage++) begin
      logic [RemWidth-1:0] difference;
      logic                take;
      step_next[stage] = step_q[stage-1];
      difference = step_q[stage-1].remainder - RemWidth'(step_q[stage-1].divisor);
      take = (step_q[stage-1].remainder >= RemWidth'(step_q[stage-1].divisor));
      step_next[stage].remainder = (take ? difference : step_q[stage-1].remainder) << 1;
      step_next[stage].quotient = {step_q[stage-1].quotient[QuotientBits-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      step_q[0] <= step_next[0];
    end
    for (int stage = 1; stage <= QuotientBits; stage++) begin
      if (valid_q[stage-1]) begin
        step_q[stage] <= step_next[stage];
      end
    end
  end

  // Round and pack
  assign last_special = step_q[QuotientBits].special;
  assign last_sign = step_q[QuotientBits].sign;
  assign last_exp = step_q[QuotientBits].exponent;
  assign last_remainder = step_q[QuotientBits].remainder;
  assign last_quotient = step_q[QuotientBits].quotient;
  assign rounded = fp_round(
      last_exp, last_quotient[QuotientBits-1:1], last_quotient[0], last_remainder != '0
  );

  always_comb begin
    if (last_special.active) begin
      packed_result = last_special.value;
    end else begin
      packed_result = fp_pack(last_sign, rounded);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[Latency-2]) begin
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
