// Upstream update arithmetic, one line pair a cycle
//
// Each step takes one error e_i, the signs of one unit point x_j and the
// reciprocal R_j, and after six stages gives the canceller delta of the pair
// and the direct-path delta of e_i against x_j. The 34-bit gain is split into
// a 17-bit unsigned low half and a 17-bit signed high half, so each product is
// one small multiply in its own stage.

module gmb_vec_update_us_arith
  import gmb_vec_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                step_valid,
    input logic        [        TAG_WIDTH-1:0] step_tag,
    input logic signed [   VecUsPartWidth-1:0] step_err_re,
    input logic signed [   VecUsPartWidth-1:0] step_err_im,
    input logic                                step_negate_re,
    input logic                                step_negate_im,
    input logic signed [VecRecipPartWidth-1:0] step_recip_re,
    input logic signed [VecRecipPartWidth-1:0] step_recip_im,
    input logic        [ VecRecipExpWidth-1:0] step_shift,
    input logic        [     VecStepWidth-1:0] step_dstep,

    output logic                                   result_valid,
    output logic           [        TAG_WIDTH-1:0] result_tag,
    output gmb_vec_delta_t                         result_delta,
    output logic signed    [VecDiagDeltaWidth-1:0] result_diag_re,
    output logic signed    [VecDiagDeltaWidth-1:0] result_diag_im,
    output logic                                   arith_busy
);

  localparam int unsigned Stages = 6;
  localparam int unsigned GainWidth = VecDiagDeltaWidth;
  localparam int unsigned HalfWidth = 17;
  localparam int unsigned LowProductWidth = HalfWidth + 1 + VecRecipPartWidth;
  localparam int unsigned HighProductWidth = HalfWidth + VecRecipPartWidth;
  localparam int unsigned LowSumWidth = LowProductWidth + 1;
  localparam int unsigned HighSumWidth = HighProductWidth + 1;
  localparam int unsigned ProductWidth = 52;
  localparam int unsigned RoundWidth = GainWidth + 1;

  typedef logic signed [GainWidth-1:0] gain_t;
  typedef logic signed [HalfWidth:0] low_half_t;
  typedef logic signed [HalfWidth-1:0] high_half_t;
  typedef logic signed [LowProductWidth-1:0] low_product_t;
  typedef logic signed [HighProductWidth-1:0] high_product_t;
  typedef logic signed [ProductWidth-1:0] wide_t;

  // Valid and tag line
  logic [Stages-1:0]                valid_q;
  logic [Stages-1:0][TAG_WIDTH-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], step_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Stages-2:0], step_tag};
  end

  assign result_valid = valid_q[Stages-1];
  assign result_tag   = tag_q[Stages-1];
  assign arith_busy   = |valid_q;

  // Stage 1: gain against the unit point
  gain_t                               err_re;
  gain_t                               err_im;
  gain_t                               gain_re_s1;
  gain_t                               gain_im_s1;
  logic signed [VecRecipPartWidth-1:0] recip_re_s1;
  logic signed [VecRecipPartWidth-1:0] recip_im_s1;
  logic        [ VecRecipExpWidth-1:0] shift_s1;
  logic        [     VecStepWidth-1:0] dstep_s1;

  assign err_re = GainWidth'(step_err_re);
  assign err_im = GainWidth'(step_err_im);

  always_ff @(posedge clk) begin
    if (step_valid) begin
      gain_re_s1  <= (step_negate_re ? -err_re : err_re) + (step_negate_im ? -err_im : err_im);
      gain_im_s1  <= (step_negate_re ? -err_im : err_im) - (step_negate_im ? -err_re : err_re);
      recip_re_s1 <= step_recip_re;
      recip_im_s1 <= step_recip_im;
      shift_s1    <= step_shift;
      dstep_s1    <= step_dstep;
    end
  end

  // Stage 2: partial products, and the rounded diagonal gain
  low_half_t                            gain_re_low;
  low_half_t                            gain_im_low;
  high_half_t                           gain_re_high;
  high_half_t                           gain_im_high;
  low_product_t                         re_re_low_s2;
  low_product_t                         im_im_low_s2;
  low_product_t                         re_im_low_s2;
  low_product_t                         im_re_low_s2;
  high_product_t                        re_re_high_s2;
  high_product_t                        im_im_high_s2;
  high_product_t                        re_im_high_s2;
  high_product_t                        im_re_high_s2;
  logic          [VecRecipExpWidth-1:0] shift_s2;
  logic          [    VecStepWidth-1:0] dstep_s2;
  logic signed   [      RoundWidth-1:0] diag_re_s2;
  logic signed   [      RoundWidth-1:0] diag_im_s2;
  logic signed   [      RoundWidth-1:0] diag_rounding;

  assign gain_re_low   = {1'b0, gain_re_s1[HalfWidth-1:0]};
  assign gain_im_low   = {1'b0, gain_im_s1[HalfWidth-1:0]};
  assign gain_re_high  = gain_re_s1[GainWidth-1:HalfWidth];
  assign gain_im_high  = gain_im_s1[GainWidth-1:HalfWidth];
  assign diag_rounding = RoundWidth'(1) <<< dstep_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      re_re_low_s2  <= gain_re_low * recip_re_s1;
      im_im_low_s2  <= gain_im_low * recip_im_s1;
      re_im_low_s2  <= gain_re_low * recip_im_s1;
      im_re_low_s2  <= gain_im_low * recip_re_s1;
      re_re_high_s2 <= gain_re_high * recip_re_s1;
      im_im_high_s2 <= gain_im_high * recip_im_s1;
      re_im_high_s2 <= gain_re_high * recip_im_s1;
      im_re_high_s2 <= gain_im_high * recip_re_s1;
      shift_s2      <= shift_s1;
      dstep_s2      <= dstep_s1;
      diag_re_s2    <= RoundWidth'(gain_re_s1) + diag_rounding;
      diag_im_s2    <= RoundWidth'(gain_im_s1) + diag_rounding;
    end
  end

  // Stage 3: complex sums of each half, and the diagonal shift
  logic signed [      LowSumWidth-1:0] v_re_low_s3;
  logic signed [      LowSumWidth-1:0] v_im_low_s3;
  logic signed [     HighSumWidth-1:0] v_re_high_s3;
  logic signed [     HighSumWidth-1:0] v_im_high_s3;
  logic        [ VecRecipExpWidth-1:0] shift_s3;
  logic signed [VecDiagDeltaWidth-1:0] diag_re_s3;
  logic signed [VecDiagDeltaWidth-1:0] diag_im_s3;
  logic signed [       RoundWidth-1:0] diag_re_shifted;
  logic signed [       RoundWidth-1:0] diag_im_shifted;

  assign diag_re_shifted = diag_re_s2 >>> ({1'b0, dstep_s2} + 1'b1);
  assign diag_im_shifted = diag_im_s2 >>> ({1'b0, dstep_s2} + 1'b1);

  // The shift is at least one place, and the top bit only repeats the sign.
  logic unused_diag_signs;
  assign unused_diag_signs = diag_re_shifted[RoundWidth-1] ^ diag_im_shifted[RoundWidth-1];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      v_re_low_s3  <= LowSumWidth'(re_re_low_s2) - LowSumWidth'(im_im_low_s2);
      v_im_low_s3  <= LowSumWidth'(re_im_low_s2) + LowSumWidth'(im_re_low_s2);
      v_re_high_s3 <= HighSumWidth'(re_re_high_s2) - HighSumWidth'(im_im_high_s2);
      v_im_high_s3 <= HighSumWidth'(re_im_high_s2) + HighSumWidth'(im_re_high_s2);
      shift_s3     <= shift_s2;
      diag_re_s3   <= diag_re_shifted[VecDiagDeltaWidth-1:0];
      diag_im_s3   <= diag_im_shifted[VecDiagDeltaWidth-1:0];
    end
  end

  // Stage 4: halves joined
  // The low half's bits below the join pass straight through, and the add
  // covers only the bits above.
  localparam int unsigned UpperWidth = ProductWidth - HalfWidth;

  wide_t                               v_re_s4;
  wide_t                               v_im_s4;
  wide_t                               rounding_s4;
  logic        [ VecRecipExpWidth-1:0] shift_s4;
  logic signed [VecDiagDeltaWidth-1:0] diag_re_s4;
  logic signed [VecDiagDeltaWidth-1:0] diag_im_s4;
  logic signed [       UpperWidth-1:0] v_re_upper;
  logic signed [       UpperWidth-1:0] v_im_upper;

  assign v_re_upper = UpperWidth'(v_re_high_s3) + UpperWidth'($signed(
      v_re_low_s3[LowSumWidth-1:HalfWidth]
  ));
  assign v_im_upper = UpperWidth'(v_im_high_s3) + UpperWidth'($signed(
      v_im_low_s3[LowSumWidth-1:HalfWidth]
  ));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      v_re_s4     <= {v_re_upper, v_re_low_s3[HalfWidth-1:0]};
      v_im_s4     <= {v_im_upper, v_im_low_s3[HalfWidth-1:0]};
      rounding_s4 <= (shift_s3 != '0) ? (ProductWidth'(1) <<< (shift_s3 - 1'b1)) : '0;
      shift_s4    <= shift_s3;
      diag_re_s4  <= diag_re_s3;
      diag_im_s4  <= diag_im_s3;
    end
  end

  // Stage 5: rounding
  // The rounding half comes decoded from stage 4.
  wide_t                               v_re_s5;
  wide_t                               v_im_s5;
  logic        [ VecRecipExpWidth-1:0] shift_s5;
  logic signed [VecDiagDeltaWidth-1:0] diag_re_s5;
  logic signed [VecDiagDeltaWidth-1:0] diag_im_s5;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      v_re_s5    <= v_re_s4 + rounding_s4;
      v_im_s5    <= v_im_s4 + rounding_s4;
      shift_s5   <= shift_s4;
      diag_re_s5 <= diag_re_s4;
      diag_im_s5 <= diag_im_s4;
    end
  end

  // Stage 6: shift and clamp
  function automatic logic signed [VecDeltaWidth-1:0] saturate_delta(input wide_t value);
    localparam wide_t Max = (ProductWidth'(1) <<< (VecDeltaWidth - 1)) - 1;
    localparam wide_t Min = -(ProductWidth'(1) <<< (VecDeltaWidth - 1));
    if (value > Max) begin
      return VecDeltaWidth'(Max);
    end
    if (value < Min) begin
      return VecDeltaWidth'(Min);
    end
    return VecDeltaWidth'(value);
  endfunction

  gmb_vec_delta_t                         delta_s6;
  logic signed    [VecDiagDeltaWidth-1:0] diag_re_s6;
  logic signed    [VecDiagDeltaWidth-1:0] diag_im_s6;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      delta_s6.re <= saturate_delta(v_re_s5 >>> shift_s5);
      delta_s6.im <= saturate_delta(v_im_s5 >>> shift_s5);
      diag_re_s6  <= diag_re_s5;
      diag_im_s6  <= diag_im_s5;
    end
  end

  assign result_delta   = delta_s6;
  assign result_diag_re = diag_re_s6;
  assign result_diag_im = diag_im_s6;

endmodule
