// Pipelined reciprocal of a direct-path estimate
//
// We normalize D = (a, b) so that its larger part has 15 magnitude bits, form
// q = an^2 + bn^2 with one 16x16 square per part, and divide |an| 2^28 and
// |bn| 2^28 by q with rounding, two quotient bits per stage on a restoring
// divider. The pipeline takes one operand per cycle and answers RecipLatency
// cycles later with the tag it was given.

module gmb_vec_recip
  import gmb_vec_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                               in_valid,
    input logic        [       TAG_WIDTH-1:0] in_tag,
    input logic signed [VecDiagPartWidth-1:0] in_re,
    input logic signed [VecDiagPartWidth-1:0] in_im,

    output logic                                out_valid,
    output logic        [        TAG_WIDTH-1:0] out_tag,
    output logic                                out_r_valid,
    output logic        [ VecRecipExpWidth-1:0] out_r_exp,
    output logic signed [VecRecipPartWidth-1:0] out_r_re,
    output logic signed [VecRecipPartWidth-1:0] out_r_im
);

  localparam int unsigned PartWidth = VecDiagPartWidth;
  localparam int unsigned LengthWidth = $clog2(PartWidth + 1);
  localparam int unsigned NormBits = 15;
  localparam int unsigned NormWidth = NormBits + 1;
  localparam int unsigned SquareWidth = 2 * NormBits + 2;
  localparam int unsigned QuotientBits = 16;
  localparam int unsigned DivStages = QuotientBits / 2;
  localparam int unsigned NumWidth = NormBits + VecRecipFracBase + 2;
  localparam int unsigned DivisorWidth = SquareWidth + 1;
  // The remainder stays below the divisor, which is at most 2^32
  localparam int unsigned RemWidth = DivisorWidth - 1;
  localparam int unsigned TrialWidth = RemWidth + 2;
  localparam int unsigned Stages = 5 + DivStages + 1;
  localparam int unsigned ExpOffset = VecRecipFracBase - NormBits;

  // Stage 1: bit length of the larger magnitude
  logic                                             valid_s1;
  logic signed [   PartWidth-1:0]                   re_s1;
  logic signed [   PartWidth-1:0]                   im_s1;
  logic        [ LengthWidth-1:0]                   length_s1;

  // Stage 2: normalized parts
  logic                                             valid_s2;
  logic signed [   NormWidth-1:0]                   re_s2;
  logic signed [   NormWidth-1:0]                   im_s2;
  logic        [ LengthWidth-1:0]                   length_s2;

  // Stage 3: squares
  logic                                             valid_s3;
  logic        [ SquareWidth-1:0]                   re_square_s3;
  logic        [ SquareWidth-1:0]                   im_square_s3;
  logic        [   NormWidth-1:0]                   re_mag_s3;
  logic        [   NormWidth-1:0]                   im_mag_s3;
  logic                                             re_neg_s3;
  logic                                             im_neg_s3;
  logic        [ LengthWidth-1:0]                   length_s3;

  // Stage 4: q
  logic                                             valid_s4;
  logic        [ SquareWidth-1:0]                   q_s4;
  logic        [   NormWidth-1:0]                   re_mag_s4;
  logic        [   NormWidth-1:0]                   im_mag_s4;
  logic                                             re_neg_s4;
  logic                                             im_neg_s4;
  logic        [ LengthWidth-1:0]                   length_s4;

  // Stage 5: dividends and divisor multiples
  logic                                             valid_s5;
  logic        [    NumWidth-1:0]                   re_num_s5;
  logic        [    NumWidth-1:0]                   im_num_s5;
  logic        [DivisorWidth+1:0]                   div3_s5;
  logic        [DivisorWidth-1:0]                   div_s5;
  logic                                             re_neg_s5;
  logic                                             im_neg_s5;
  logic        [ LengthWidth-1:0]                   length_s5;

  // Divider stages
  logic        [     DivStages:0]                   div_valid;
  logic        [     DivStages:0][    RemWidth-1:0] re_rem;
  logic        [     DivStages:0][    RemWidth-1:0] im_rem;
  logic        [     DivStages:0][    NumWidth-1:0] re_num;
  logic        [     DivStages:0][    NumWidth-1:0] im_num;
  logic        [     DivStages:0][QuotientBits-1:0] re_quo;
  logic        [     DivStages:0][QuotientBits-1:0] im_quo;
  logic        [     DivStages:0][DivisorWidth+1:0] div3;
  logic        [     DivStages:0][DivisorWidth-1:0] div;
  logic        [     DivStages:0]                   re_neg;
  logic        [     DivStages:0]                   im_neg;
  logic        [     DivStages:0][ LengthWidth-1:0] length;

  logic        [      Stages-1:0][   TAG_WIDTH-1:0] tag_q;
  logic signed [   PartWidth-1:0]                   re_shifted;
  logic signed [   PartWidth-1:0]                   im_shifted;
  logic signed [ SquareWidth-1:0]                   re_square;
  logic signed [ SquareWidth-1:0]                   im_square;

  function automatic logic [PartWidth-1:0] magnitude(input logic signed [PartWidth-1:0] value);
    return value[PartWidth-1] ? PartWidth'(-value) : PartWidth'(value);
  endfunction

  function automatic logic [LengthWidth-1:0] bit_length(input logic [PartWidth-1:0] value);
    logic [LengthWidth-1:0] found;
    found = '0;
    for (int unsigned bit_index = 0; bit_index < PartWidth; bit_index++) begin
      if (value[bit_index]) begin
        found = LengthWidth'(bit_index + 1);
      end
    end
    return found;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // Normalization
  always_comb begin
    if (length_s1 >= LengthWidth'(NormBits)) begin
      re_shifted = re_s1 >>> (length_s1 - LengthWidth'(NormBits));
      im_shifted = im_s1 >>> (length_s1 - LengthWidth'(NormBits));
    end else begin
      re_shifted = re_s1 <<< (LengthWidth'(NormBits) - length_s1);
      im_shifted = im_s1 <<< (LengthWidth'(NormBits) - length_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      re_s1     <= in_re;
      im_s1     <= in_im;
      length_s1 <= bit_length(magnitude(in_re) | magnitude(in_im));
    end
    if (valid_s1) begin
      re_s2     <= re_shifted[NormWidth-1:0];
      im_s2     <= im_shifted[NormWidth-1:0];
      length_s2 <= length_s1;
    end
  end

  // Squares
  assign re_square = re_s2 * re_s2;
  assign im_square = im_s2 * im_s2;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      re_square_s3 <= re_square;
      im_square_s3 <= im_square;
      re_mag_s3    <= re_s2[NormWidth-1] ? NormWidth'(-re_s2) : NormWidth'(re_s2);
      im_mag_s3    <= im_s2[NormWidth-1] ? NormWidth'(-im_s2) : NormWidth'(im_s2);
      re_neg_s3    <= re_s2[NormWidth-1];
      im_neg_s3    <= !im_s2[NormWidth-1] && im_s2 != '0;
      length_s3    <= length_s2;
    end
  end

  // q, then the dividends 2|u| + q and the divisors 2q and 6q
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      q_s4      <= re_square_s3 + im_square_s3;
      re_mag_s4 <= re_mag_s3;
      im_mag_s4 <= im_mag_s3;
      re_neg_s4 <= re_neg_s3;
      im_neg_s4 <= im_neg_s3;
      length_s4 <= length_s3;
    end
    if (valid_s4) begin
      re_num_s5 <= {re_mag_s4, (VecRecipFracBase + 1)'(0)} + NumWidth'(q_s4);
      im_num_s5 <= {im_mag_s4, (VecRecipFracBase + 1)'(0)} + NumWidth'(q_s4);
      div_s5    <= {q_s4, 1'b0};
      div3_s5   <= (DivisorWidth + 2)'({q_s4, 1'b0}) + (DivisorWidth + 2)'({q_s4, 2'b0});
      re_neg_s5 <= re_neg_s4;
      im_neg_s5 <= im_neg_s4;
      length_s5 <= length_s4;
    end
  end

  // The quotient is below 2^15, so the dividend without its low 16 bits is
  // already smaller than the divisor.
  assign div_valid[0] = valid_s5;
  assign re_rem[0]    = RemWidth'(re_num_s5 >> QuotientBits);
  assign im_rem[0]    = RemWidth'(im_num_s5 >> QuotientBits);
  assign re_num[0]    = re_num_s5;
  assign im_num[0]    = im_num_s5;
  assign re_quo[0]    = '0;
  assign im_quo[0]    = '0;
  assign div3[0]      = div3_s5;
  assign div[0]       = div_s5;
  assign re_neg[0]    = re_neg_s5;
  assign im_neg[0]    = im_neg_s5;
  assign length[0]    = length_s5;

  for (genvar stage = 0; stage < DivStages; stage++) begin : g_divide
    localparam int unsigned BitLow = QuotientBits - 2 * (stage + 1);

    logic [TrialWidth-1:0] re_trial;
    logic [TrialWidth-1:0] im_trial;
    logic [  TrialWidth:0] re_minus [4];
    logic [  TrialWidth:0] im_minus [4];
    logic [           1:0] re_digit;
    logic [           1:0] im_digit;
    logic [  TrialWidth:0] re_next;
    logic [  TrialWidth:0] im_next;

    // Radix-4 step: the largest multiple of the divisor that fits
    assign re_trial = {re_rem[stage], re_num[stage][BitLow+:2]};
    assign im_trial = {im_rem[stage], im_num[stage][BitLow+:2]};

    assign re_minus[0] = {1'b0, re_trial};
    assign im_minus[0] = {1'b0, im_trial};
    assign re_minus[1] = {1'b0, re_trial} - (TrialWidth + 1)'(div[stage]);
    assign im_minus[1] = {1'b0, im_trial} - (TrialWidth + 1)'(div[stage]);
    assign re_minus[2] = {1'b0, re_trial} - (TrialWidth + 1)'({div[stage], 1'b0});
    assign im_minus[2] = {1'b0, im_trial} - (TrialWidth + 1)'({div[stage], 1'b0});
    assign re_minus[3] = {1'b0, re_trial} - (TrialWidth + 1)'(div3[stage]);
    assign im_minus[3] = {1'b0, im_trial} - (TrialWidth + 1)'(div3[stage]);

    assign re_digit = !re_minus[3][TrialWidth] ? 2'd3 : !re_minus[2][TrialWidth] ? 2'd2 :
        !re_minus[1][TrialWidth] ? 2'd1 : 2'd0;
    assign im_digit = !im_minus[3][TrialWidth] ? 2'd3 : !im_minus[2][TrialWidth] ? 2'd2 :
        !im_minus[1][TrialWidth] ? 2'd1 : 2'd0;
    assign re_next = re_minus[re_digit];
    assign im_next = im_minus[im_digit];

    // The remainder stays below the divisor, and the quotient below 2^15
    logic unused_step;
    assign unused_step = ^{re_next[TrialWidth:RemWidth], im_next[TrialWidth:RemWidth],
                           re_quo[stage][QuotientBits-1-:2], im_quo[stage][QuotientBits-1-:2]};

    logic                    valid_q;
    logic [    RemWidth-1:0] re_rem_q;
    logic [    RemWidth-1:0] im_rem_q;
    logic [    NumWidth-1:0] re_num_q;
    logic [    NumWidth-1:0] im_num_q;
    logic [QuotientBits-1:0] re_quo_q;
    logic [QuotientBits-1:0] im_quo_q;
    logic [DivisorWidth+1:0] div3_q;
    logic [DivisorWidth-1:0] div_q;
    logic                    re_neg_q;
    logic                    im_neg_q;
    logic [ LengthWidth-1:0] length_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= div_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (div_valid[stage]) begin
        re_rem_q <= re_next[RemWidth-1:0];
        im_rem_q <= im_next[RemWidth-1:0];
        re_num_q <= re_num[stage];
        im_num_q <= im_num[stage];
        re_quo_q <= {re_quo[stage][QuotientBits-3:0], re_digit};
        im_quo_q <= {im_quo[stage][QuotientBits-3:0], im_digit};
        div3_q   <= div3[stage];
        div_q    <= div[stage];
        re_neg_q <= re_neg[stage];
        im_neg_q <= im_neg[stage];
        length_q <= length[stage];
      end
    end

    assign div_valid[stage+1] = valid_q;
    assign re_rem[stage+1]    = re_rem_q;
    assign im_rem[stage+1]    = im_rem_q;
    assign re_num[stage+1]    = re_num_q;
    assign im_num[stage+1]    = im_num_q;
    assign re_quo[stage+1]    = re_quo_q;
    assign im_quo[stage+1]    = im_quo_q;
    assign div3[stage+1]      = div3_q;
    assign div[stage+1]       = div_q;
    assign re_neg[stage+1]    = re_neg_q;
    assign im_neg[stage+1]    = im_neg_q;
    assign length[stage+1]    = length_q;
  end

  // Signs, exponent and the zero case
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= div_valid[DivStages];
    end
  end

  always_ff @(posedge clk) begin
    if (div_valid[DivStages]) begin
      if (length[DivStages] == '0) begin
        out_r_valid <= 1'b0;
        out_r_exp   <= '0;
        out_r_re    <= '0;
        out_r_im    <= '0;
      end else begin
        out_r_valid <= 1'b1;
        out_r_exp   <= VecRecipExpWidth'(length[DivStages]) + VecRecipExpWidth'(ExpOffset);
        out_r_re    <= re_neg[DivStages] ? -re_quo[DivStages] : re_quo[DivStages];
        out_r_im    <= im_neg[DivStages] ? -im_quo[DivStages] : im_quo[DivStages];
      end
    end
  end

  // Tag beside the operand
  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign out_tag = tag_q[Stages-1];

  // Remainders and the sign bits above the normalized parts end here
  logic unused_tail;
  assign unused_tail = ^{re_rem[DivStages], im_rem[DivStages], re_num[DivStages],
                         im_num[DivStages], div3[DivStages], div[DivStages],
                         re_shifted[PartWidth-1:NormWidth], im_shifted[PartWidth-1:NormWidth]};

endmodule
