// Initial coefficient of one reference tone from the training average
//
// The tone X and the average sum S enter one cycle after the tone was
// accepted. S is normalized to an 18-bit Y, X conj(Y) and |Y|^2 are formed,
// the reciprocal of |Y|^2 and the line's scale are brought to a normalized
// factor, and the product with the normalized numerator gives an 18-bit
// mantissa whose top magnitude lies in [2^15, 2^16]. The shift e is summed
// from the bit lengths along the way. Results leave 33 cycles after entry.

module gmb_feq_train
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 calc_start,
    input gmb_feq_acc_t                         calc_sum,
    input logic         [        ToneWidth-1:0] calc_x_re,
    input logic         [        ToneWidth-1:0] calc_x_im,
    input logic         [FeqTrainLog2Width-1:0] calc_log2,
    input logic         [FeqScaleMantWidth-1:0] calc_mant,
    input logic         [ FeqScaleExpWidth-1:0] calc_exp,

    output logic                    calc_valid,
    output logic [FeqCoefWidth-1:0] calc_re,
    output logic [FeqCoefWidth-1:0] calc_im,
    output logic [ FeqExpWidth-1:0] calc_shift,
    output logic                    calc_zeroed
);

  // Stage in which each group of flops holds the tone, entry being stage 0
  localparam int unsigned StageEntry = 1;
  localparam int unsigned StageBits = 2;
  localparam int unsigned StageLength = 3;
  localparam int unsigned StageNorm = 4;
  localparam int unsigned StageProduct = StageNorm + 4;
  localparam int unsigned StagePower = StageProduct + 1;
  localparam int unsigned StageNumBits = StagePower + 1;
  localparam int unsigned StageNumLength = StageNumBits + 1;
  localparam int unsigned StageNumNorm = StageNumLength + 1;
  localparam int unsigned StageRecip = StagePower + 11;
  localparam int unsigned StageScale = StageRecip + 4;
  localparam int unsigned StageScaleLength = StageScale + 1;
  localparam int unsigned StageScaleNorm = StageScaleLength + 1;
  localparam int unsigned StageFinal = StageScaleNorm + 4;
  localparam int unsigned StageFinalBits = StageFinal + 1;
  localparam int unsigned StageFinalLength = StageFinalBits + 1;
  localparam int unsigned StageMantissa = StageFinalLength + 1;

  localparam int unsigned NormWidth = 18;
  localparam logic [BitLengthWidth-1:0] NormTarget = BitLengthWidth'(NormWidth - 1);
  localparam int unsigned ScaleNormWidth = 17;
  localparam logic [BitLengthWidth-1:0] MantissaTarget = BitLengthWidth'(16);
  localparam logic [BitLengthWidth-1:0] ScaleTarget = BitLengthWidth'(17);
  localparam int unsigned PowerProductWidth = 2 * NormWidth;
  localparam int unsigned PowerAccSumWidth = PowerProductWidth;
  localparam int unsigned NumProductWidth = ToneWidth + NormWidth;
  localparam int unsigned NumAccSumWidth = NumProductWidth + 1;
  localparam int unsigned RecipWidth = 18;
  localparam int unsigned ScaleProductWidth = RecipWidth + 1 + FeqScaleMantWidth + 1;
  localparam int unsigned FinalProductWidth = NormWidth + ScaleNormWidth + 1;
  localparam int unsigned ExpWidth = 9;
  localparam int signed ExpBias = 65;
  localparam int signed ShiftMax = (1 << FeqExpWidth) - 1;
  localparam int unsigned WideWidth = 64;

  function automatic logic [WideWidth-1:0] magnitude(input logic signed [WideWidth-1:0] value);
    return value[WideWidth-1] ? WideWidth'(-value) : WideWidth'(value);
  endfunction

  // value x 2^(target - length), a floor shift when the length is larger
  function automatic logic signed [WideWidth-1:0] normalize(
      input logic signed [WideWidth-1:0] value, input logic [BitLengthWidth-1:0] length,
      input logic [BitLengthWidth-1:0] target);
    if (length > target) begin
      return value >>> (length - target);
    end
    return value <<< (target - length);
  endfunction

  logic        [             StageMantissa:1] valid_q;

  // Average and tone
  logic signed [             AccSumWidth-1:0] sum_re_q         [                  StageLength:1];
  logic signed [             AccSumWidth-1:0] sum_im_q         [                  StageLength:1];
  logic signed [               ToneWidth-1:0] x_re_q           [                    StageNorm:1];
  logic signed [               ToneWidth-1:0] x_im_q           [                    StageNorm:1];
  logic        [             AccSumWidth-1:0] sum_bits_q;
  logic        [          BitLengthWidth-1:0] sum_length_q;
  logic signed [               NormWidth-1:0] y_re_q;
  logic signed [               NormWidth-1:0] y_im_q;

  // Power and numerator
  logic        [       PowerProductWidth-1:0] product_yy_re;
  logic        [       PowerProductWidth-1:0] product_yy_im;
  logic        [         NumProductWidth-1:0] product_xr_yr;
  logic        [         NumProductWidth-1:0] product_xi_yi;
  logic        [         NumProductWidth-1:0] product_xi_yr;
  logic        [         NumProductWidth-1:0] product_xr_yi;
  logic        [        PowerAccSumWidth-1:0] power_q;
  logic signed [          NumAccSumWidth-1:0] num_re_q         [      StageNumLength:StagePower];
  logic signed [          NumAccSumWidth-1:0] num_im_q         [      StageNumLength:StagePower];
  logic        [          NumAccSumWidth-1:0] num_bits_q;
  logic        [          BitLengthWidth-1:0] num_length_q;
  logic signed [               NormWidth-1:0] num_norm_re_q    [    StageScaleNorm:StageNumNorm];
  logic signed [               NormWidth-1:0] num_norm_im_q    [    StageScaleNorm:StageNumNorm];

  // Reciprocal and scale
  logic        [              RecipWidth-1:0] recip_value;
  logic        [          BitLengthWidth-1:0] recip_length;
  logic        [       FeqScaleMantWidth-1:0] mant_q           [                   StageRecip:1];
  logic        [       ScaleProductWidth-1:0] product_scale;
  logic        [       ScaleProductWidth-1:0] scale_q;
  logic        [          BitLengthWidth-1:0] scale_length_q;
  logic        [          ScaleNormWidth-1:0] scale_norm_q;

  // Result
  logic        [       FinalProductWidth-1:0] product_final_re;
  logic        [       FinalProductWidth-1:0] product_final_im;
  logic signed [       FinalProductWidth-1:0] final_re_q       [StageFinalLength:StageFinalBits];
  logic signed [       FinalProductWidth-1:0] final_im_q       [StageFinalLength:StageFinalBits];
  logic        [       FinalProductWidth-1:0] final_bits_q;
  logic        [          BitLengthWidth-1:0] final_length_q;
  logic signed [            FeqCoefWidth-1:0] mant_re_q;
  logic signed [            FeqCoefWidth-1:0] mant_im_q;

  // Exponent and exceptions, carried with the tone
  logic signed [                ExpWidth-1:0] exp_q            [      StageMantissa:StageLength];
  logic        [   StageMantissa:StageLength] zero_counted_q;
  logic        [StageMantissa:StageNumLength] zero_quiet_q;
  logic        [       FeqTrainLog2Width-1:0] log2_q;
  logic        [        FeqScaleExpWidth-1:0] exp_field_q;

  logic                                       out_valid_q;
  logic        [            FeqCoefWidth-1:0] out_re_q;
  logic        [            FeqCoefWidth-1:0] out_im_q;
  logic        [             FeqExpWidth-1:0] out_shift_q;
  logic                                       out_zeroed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StageMantissa-1:1], calc_start};
    end
  end

  // Entry
  always_ff @(posedge clk) begin
    if (calc_start) begin
      sum_re_q[1] <= $signed(calc_sum.re);
      sum_im_q[1] <= $signed(calc_sum.im);
      x_re_q[1]   <= $signed(calc_x_re);
      x_im_q[1]   <= $signed(calc_x_im);
      mant_q[1]   <= calc_mant;
      log2_q      <= calc_log2;
      exp_field_q <= calc_exp;
    end
  end

  for (genvar stage = StageEntry + 1; stage <= StageLength; stage++) begin : g_sum
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        sum_re_q[stage] <= sum_re_q[stage-1];
        sum_im_q[stage] <= sum_im_q[stage-1];
      end
    end
  end

  for (genvar stage = StageEntry + 1; stage <= StageNorm; stage++) begin : g_x
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        x_re_q[stage] <= x_re_q[stage-1];
        x_im_q[stage] <= x_im_q[stage-1];
      end
    end
  end

  for (genvar stage = StageEntry + 1; stage <= StageRecip; stage++) begin : g_mant
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        mant_q[stage] <= mant_q[stage-1];
      end
    end
  end

  // Bit length of the average
  // The OR of the two magnitudes has the bit length of the larger one.
  always_ff @(posedge clk) begin
    if (valid_q[StageEntry]) begin
      sum_bits_q <= AccSumWidth'(magnitude(WideWidth'(sum_re_q[StageEntry]))) |
          AccSumWidth'(magnitude(WideWidth'(sum_im_q[StageEntry])));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageBits]) begin
      sum_length_q <= bit_length(BitLengthInWidth'(sum_bits_q));
    end
  end

  // Normalized average
  always_ff @(posedge clk) begin
    if (valid_q[StageLength]) begin
      y_re_q <= NormWidth'(normalize(WideWidth'(sum_re_q[StageLength]), sum_length_q, NormTarget));
      y_im_q <= NormWidth'(normalize(WideWidth'(sum_im_q[StageLength]), sum_length_q, NormTarget));
    end
  end

  // Power and numerator products
  gmb_feq_mul #(
      .A_WIDTH(NormWidth),
      .B_WIDTH(NormWidth)
  ) u_mul_yy_re (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNorm]),
      .mul_a      (y_re_q),
      .mul_b      (y_re_q),
      .mul_product(product_yy_re)
  );

  gmb_feq_mul #(
      .A_WIDTH(NormWidth),
      .B_WIDTH(NormWidth)
  ) u_mul_yy_im (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNorm]),
      .mul_a      (y_im_q),
      .mul_b      (y_im_q),
      .mul_product(product_yy_im)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(NormWidth)
  ) u_mul_xr_yr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNorm]),
      .mul_a      (x_re_q[StageNorm]),
      .mul_b      (y_re_q),
      .mul_product(product_xr_yr)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(NormWidth)
  ) u_mul_xi_yi (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNorm]),
      .mul_a      (x_im_q[StageNorm]),
      .mul_b      (y_im_q),
      .mul_product(product_xi_yi)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(NormWidth)
  ) u_mul_xi_yr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNorm]),
      .mul_a      (x_im_q[StageNorm]),
      .mul_b      (y_re_q),
      .mul_product(product_xi_yr)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(NormWidth)
  ) u_mul_xr_yi (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNorm]),
      .mul_a      (x_re_q[StageNorm]),
      .mul_b      (y_im_q),
      .mul_product(product_xr_yi)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageProduct]) begin
      power_q <= product_yy_re + product_yy_im;
      num_re_q[StagePower] <= NumAccSumWidth'($signed(
          product_xr_yr
      )) + NumAccSumWidth'($signed(
          product_xi_yi
      ));
      num_im_q[StagePower] <= NumAccSumWidth'($signed(
          product_xi_yr
      )) - NumAccSumWidth'($signed(
          product_xr_yi
      ));
    end
  end

  for (genvar stage = StagePower + 1; stage <= StageNumLength; stage++) begin : g_num
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        num_re_q[stage] <= num_re_q[stage-1];
        num_im_q[stage] <= num_im_q[stage-1];
      end
    end
  end

  // Reciprocal of the power
  gmb_feq_recip #(
      .Q_WIDTH(PowerAccSumWidth)
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .recip_start (valid_q[StagePower]),
      .recip_q     (power_q),
      .recip_value (recip_value),
      .recip_length(recip_length)
  );

  // Normalized numerator
  always_ff @(posedge clk) begin
    if (valid_q[StagePower]) begin
      num_bits_q <= NumAccSumWidth'(magnitude(WideWidth'(num_re_q[StagePower]))) |
          NumAccSumWidth'(magnitude(WideWidth'(num_im_q[StagePower])));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageNumBits]) begin
      num_length_q <= bit_length(BitLengthInWidth'(num_bits_q));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageNumLength]) begin
      num_norm_re_q[StageNumNorm] <= NormWidth'(normalize(
          WideWidth'(num_re_q[StageNumLength]), num_length_q, NormTarget
      ));
      num_norm_im_q[StageNumNorm] <= NormWidth'(normalize(
          WideWidth'(num_im_q[StageNumLength]), num_length_q, NormTarget
      ));
    end
  end

  for (genvar stage = StageNumNorm + 1; stage <= StageScaleNorm; stage++) begin : g_num_norm
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        num_norm_re_q[stage] <= num_norm_re_q[stage-1];
        num_norm_im_q[stage] <= num_norm_im_q[stage-1];
      end
    end
  end

  // Scale K = R1 M, normalized to 17 bits
  gmb_feq_mul #(
      .A_WIDTH(RecipWidth + 1),
      .B_WIDTH(FeqScaleMantWidth + 1)
  ) u_mul_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageRecip]),
      .mul_a      ({1'b0, recip_value}),
      .mul_b      ({1'b0, mant_q[StageRecip]}),
      .mul_product(product_scale)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageScale]) begin
      scale_q <= product_scale;
      scale_length_q <= bit_length(BitLengthInWidth'(product_scale));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageScaleLength]) begin
      scale_norm_q <= ScaleNormWidth'(normalize(WideWidth'(scale_q), scale_length_q, ScaleTarget));
    end
  end

  // Product of numerator and scale
  gmb_feq_mul #(
      .A_WIDTH(NormWidth),
      .B_WIDTH(ScaleNormWidth + 1)
  ) u_mul_final_re (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageScaleNorm]),
      .mul_a      (num_norm_re_q[StageScaleNorm]),
      .mul_b      ({1'b0, scale_norm_q}),
      .mul_product(product_final_re)
  );

  gmb_feq_mul #(
      .A_WIDTH(NormWidth),
      .B_WIDTH(ScaleNormWidth + 1)
  ) u_mul_final_im (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageScaleNorm]),
      .mul_a      (num_norm_im_q[StageScaleNorm]),
      .mul_b      ({1'b0, scale_norm_q}),
      .mul_product(product_final_im)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageFinal]) begin
      final_re_q[StageFinalBits] <= $signed(product_final_re);
      final_im_q[StageFinalBits] <= $signed(product_final_im);
      final_bits_q <= FinalProductWidth'(magnitude(
          WideWidth'($signed(product_final_re))
      )) | FinalProductWidth'(magnitude(
          WideWidth'($signed(product_final_im))
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageFinalBits]) begin
      final_re_q[StageFinalLength] <= final_re_q[StageFinalBits];
      final_im_q[StageFinalLength] <= final_im_q[StageFinalBits];
      final_length_q <= bit_length(BitLengthInWidth'(final_bits_q));
    end
  end

  // Mantissa, top magnitude in [2^15, 2^16]
  always_ff @(posedge clk) begin
    if (valid_q[StageFinalLength]) begin
      mant_re_q <= FeqCoefWidth'(normalize(
          WideWidth'(final_re_q[StageFinalLength]), final_length_q, MantissaTarget
      ));
      mant_im_q <= FeqCoefWidth'(normalize(
          WideWidth'(final_im_q[StageFinalLength]), final_length_q, MantissaTarget
      ));
    end
  end

  // Shift e = 65 + n + q - A - F - r - k - f, gathered as the lengths appear
  always_ff @(posedge clk) begin
    if (valid_q[StageBits]) begin
      exp_q[StageLength] <= ExpWidth'(ExpBias) - ExpWidth'(log2_q) - ExpWidth'($signed(
          exp_field_q
      )) + ExpWidth'(bit_length(
          BitLengthInWidth'(sum_bits_q)
      ));
      zero_counted_q[StageLength] <= (sum_bits_q == '0);
    end
  end

  for (genvar stage = StageLength + 1; stage <= StageMantissa; stage++) begin : g_exp
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        if (stage == StageNumNorm) begin
          exp_q[stage] <= exp_q[stage-1] - ExpWidth'(num_length_q);
        end else if (stage == StageRecip + 1) begin
          exp_q[stage] <= exp_q[stage-1] + ExpWidth'(recip_length);
        end else if (stage == StageScaleNorm) begin
          exp_q[stage] <= exp_q[stage-1] - ExpWidth'(scale_length_q);
        end else if (stage == StageMantissa) begin
          exp_q[stage] <= exp_q[stage-1] - ExpWidth'(final_length_q);
        end else begin
          exp_q[stage] <= exp_q[stage-1];
        end
        zero_counted_q[stage] <= zero_counted_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageNumBits]) begin
      zero_quiet_q[StageNumLength] <= (num_bits_q == '0);
    end
  end

  for (genvar stage = StageNumLength + 1; stage <= StageMantissa; stage++) begin : g_quiet
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        zero_quiet_q[stage] <= zero_quiet_q[stage-1] ||
            ((stage == StageScaleNorm) && (scale_q == '0));
      end
    end
  end

  // Exceptions, in the order of the specification
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[StageMantissa];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageMantissa]) begin
      out_re_q     <= mant_re_q;
      out_im_q     <= mant_im_q;
      out_shift_q  <= FeqExpWidth'(exp_q[StageMantissa]);
      out_zeroed_q <= 1'b0;
      if (zero_counted_q[StageMantissa]) begin
        out_zeroed_q <= 1'b1;
      end
      if (zero_counted_q[StageMantissa] || zero_quiet_q[StageMantissa] ||
          exp_q[StageMantissa] < 0 || exp_q[StageMantissa] > ExpWidth'(ShiftMax)) begin
        out_re_q    <= '0;
        out_im_q    <= '0;
        out_shift_q <= '0;
      end
      if (!zero_counted_q[StageMantissa] && !zero_quiet_q[StageMantissa] && exp_q[StageMantissa] < 0) begin
        out_zeroed_q <= 1'b1;
      end
    end
  end

  assign calc_valid  = out_valid_q;
  assign calc_re     = out_re_q;
  assign calc_im     = out_im_q;
  assign calc_shift  = out_shift_q;
  assign calc_zeroed = out_zeroed_q;

endmodule
