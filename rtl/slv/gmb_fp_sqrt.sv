// binary32 square root, correctly rounded, subnormals flushed
//
// A digit-by-digit restoring recurrence, one root bit per stage. The
// significand is doubled for an even biased exponent so that the root always
// lies in [1, 2), and 25 root bits give the result and its guard bit. The final
// remainder supplies the sticky bit. An exact tie cannot occur.

module gmb_fp_sqrt
  import gmb_slv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  fp_t  in_a,
    output logic out_valid,
    output fp_t  out_result
);

  localparam int unsigned RootBits = FpMantWidth + 1;
  localparam int unsigned Latency = RootBits + 2;
  localparam int unsigned RadicandWidth = 2 * RootBits;
  localparam int unsigned RemWidth = RootBits + 3;
  localparam int unsigned OddShift = RadicandWidth - FpMantWidth - 1;
  localparam int unsigned EvenShift = RadicandWidth - FpMantWidth;

  typedef struct packed {
    logic active;
    fp_t  value;
  } special_t;

  typedef struct packed {
    special_t                 special;
    logic [FpExpWidth-1:0]    exponent;
    logic [RadicandWidth-1:0] radicand;
    logic [RemWidth-1:0]      remainder;
    logic [RootBits-1:0]      root;
  } step_t;

  logic        [    Latency-1:0] valid_q;

  fp_fields_t                    a_fields;
  fp_class_t                     a_class;
  logic        [FpMantWidth-1:0] a_mant;
  special_t                      special_s0;

  step_t                         step_q         [RootBits+1];
  step_t                         step_next      [RootBits+1];

  special_t                      last_special;
  logic        [ FpExpWidth-1:0] last_exp;
  logic        [   RemWidth-1:0] last_remainder;
  logic        [   RootBits-1:0] last_root;
  fp_rounded_t                   rounded;
  fp_t                           packed_result;
  fp_t                           result_q;

  assign a_fields = in_a;
  assign a_class  = fp_classify(in_a[FpWidth-2:0]);
  assign a_mant   = {1'b1, a_fields.fraction};

  always_comb begin
    special_s0 = '{active: 1'b0, value: '0};
    if (a_class.is_nan || (a_fields.sign && !a_class.is_zero)) begin
      special_s0 = '{active: 1'b1, value: FpQuietNan};
    end else if (a_class.is_zero) begin
      special_s0 = '{active: 1'b1, value: {a_fields.sign, (FpWidth - 1)'(0)}};
    end else if (a_class.is_inf) begin
      special_s0 = '{active: 1'b1, value: {1'b0, FpExpMax, FpFracWidth'(0)}};
    end
  end

  // Radicand and halved exponent, then one root bit per stage
  always_comb begin
    step_next[0].special = special_s0;
    if (a_fields.exponent[0]) begin
      step_next[0].radicand = RadicandWidth'(a_mant) << OddShift;
      step_next[0].exponent = FpExpWidth'((9'(a_fields.exponent) + 9'(FpBias)) >> 1);
    end else begin
      step_next[0].radicand = RadicandWidth'(a_mant) << EvenShift;
      step_next[0].exponent = FpExpWidth'((9'(a_fields.exponent) + 9'(FpBias - 1)) >> 1);
    end
    step_next[0].remainder = '0;
    step_next[0].root = '0;

    for (int stage = 1; stage <= RootBits; stage++) begin
      logic [RemWidth-1:0] partial;
      logic [RemWidth-1:0] trial;
      logic                take;
      step_next[stage] = step_q[stage-1];
      partial = {
        step_q[stage-1].remainder[RemWidth-3:0], step_q[stage-1].radicand[RadicandWidth-1-:2]
      };
      trial = RemWidth'({step_q[stage-1].root, 2'b01});
      take = (partial >= trial);
      step_next[stage].remainder = take ? partial - trial : partial;
      step_next[stage].root = {step_q[stage-1].root[RootBits-2:0], take};
      step_next[stage].radicand = step_q[stage-1].radicand << 2;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      step_q[0] <= step_next[0];
    end
    for (int stage = 1; stage <= RootBits; stage++) begin
      if (valid_q[stage-1]) begin
        step_q[stage] <= step_next[stage];
      end
    end
  end

  // Round and pack; the root is below 2, so the exponent stays in range
  assign last_special = step_q[RootBits].special;
  assign last_exp = step_q[RootBits].exponent;
  assign last_remainder = step_q[RootBits].remainder;
  assign last_root = step_q[RootBits].root;
  assign rounded = fp_round(
      fp_exp_t'(last_exp), last_root[RootBits-1:1], last_root[0], last_remainder != '0
  );

  always_comb begin
    if (last_special.active) begin
      packed_result = last_special.value;
    end else begin
      packed_result = fp_pack(1'b0, rounded);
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
