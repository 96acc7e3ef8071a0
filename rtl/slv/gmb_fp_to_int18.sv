// binary32 times 2^in_scale to an 18-bit tap
//
// The scaled value is rounded to the nearest integer with ties to even and
// clamped to the 18-bit range. Infinity clamps by its sign and NaN gives zero.

module gmb_fp_to_int18
  import gmb_slv_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  fp_t                                in_a,
    input  logic signed [SlvTapScaleWidth-1:0] in_scale,
    output logic                               out_valid,
    output logic        [SlvTapValueWidth-1:0] out_tap
);

  localparam int unsigned Latency = 2;
  localparam int unsigned TapWidth = SlvTapValueWidth;
  localparam int unsigned ShiftMax = FpMantWidth + 1;
  localparam int unsigned ShiftWidth = $clog2(ShiftMax + 1);
  localparam int unsigned ExtWidth = FpMantWidth + 1;
  localparam logic signed [FpExpCalcWidth-1:0] UnitExponent = FpExpCalcWidth'(FpBias + FpFracWidth);
  localparam logic [TapWidth-1:0] TapMax = {1'b0, {(TapWidth - 1) {1'b1}}};
  localparam logic [TapWidth-1:0] TapMin = {1'b1, {(TapWidth - 1) {1'b0}}};
  localparam logic [FpMantWidth:0] MagnitudeLimit = (FpMantWidth + 1)'(1) << (TapWidth - 1);

  typedef logic signed [FpExpCalcWidth-1:0] exp_calc_t;

  typedef enum logic [1:0] {
    KIND_ZERO,
    KIND_SATURATE,
    KIND_SHIFT
  } kind_e;

  logic [Latency-1:0] valid_q;

  fp_fields_t a_fields;
  fp_class_t a_class;
  exp_calc_t right_shift;
  kind_e kind_s0;

  kind_e kind_s1_q;
  logic sign_s1_q;
  logic [ShiftWidth-1:0] shift_s1_q;
  logic [FpMantWidth-1:0] mant_s1_q;

  logic [ExtWidth+FpMantWidth-1:0] shifted;
  logic [FpMantWidth-1:0] integer_part;
  logic guard;
  logic round_up;
  logic sticky;
  logic [FpMantWidth:0] magnitude;
  logic [TapWidth-1:0] tap_value;
  logic [TapWidth-1:0] tap_q;

  assign a_fields = in_a;
  assign a_class = fp_classify(in_a[FpWidth-2:0]);

  // The significand is an integer times 2^(exponent - 150 + scale); any
  // left shift already exceeds the range.
  assign right_shift = UnitExponent - exp_calc_t'(a_fields.exponent) - exp_calc_t'(in_scale);

  always_comb begin
    if (a_class.is_nan || a_class.is_zero) begin
      kind_s0 = KIND_ZERO;
    end else if (a_class.is_inf || (right_shift <= exp_calc_t'(0))) begin
      kind_s0 = KIND_SATURATE;
    end else if (right_shift > exp_calc_t'(ShiftMax)) begin
      kind_s0 = KIND_ZERO;
    end else begin
      kind_s0 = KIND_SHIFT;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      kind_s1_q  <= kind_s0;
      sign_s1_q  <= a_fields.sign;
      shift_s1_q <= ShiftWidth'(right_shift);
      mant_s1_q  <= {1'b1, a_fields.fraction};
    end
  end

  // Shift, round and clamp
  assign shifted = {mant_s1_q, ExtWidth'(0)} >> shift_s1_q;
  assign integer_part = shifted[ExtWidth+FpMantWidth-1:ExtWidth];
  assign guard = shifted[ExtWidth-1];
  assign sticky = |shifted[ExtWidth-2:0];
  assign round_up = guard && (sticky || integer_part[0]);
  assign magnitude = {1'b0, integer_part} + (FpMantWidth + 1)'(round_up);

  always_comb begin
    tap_value = '0;
    if (kind_s1_q == KIND_SATURATE) begin
      tap_value = sign_s1_q ? TapMin : TapMax;
    end else if (kind_s1_q == KIND_SHIFT) begin
      if (sign_s1_q) begin
        tap_value = (magnitude >= MagnitudeLimit) ? TapMin : -TapWidth'(magnitude);
      end else begin
        tap_value = (magnitude >= MagnitudeLimit) ? TapMax : TapWidth'(magnitude);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      tap_q <= tap_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[Latency-1];
  assign out_tap   = tap_q;

endmodule
