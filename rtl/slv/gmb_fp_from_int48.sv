// Signed 48-bit integer to binary32 with an exact power-of-two scale
//
// The magnitude is normalized and rounded to nearest even, then the exponent
// is lowered by in_scale. A nonzero word is at least 1 and in_scale is at most
// 63, so the biased exponent stays within 64 .. 175 and needs no range check.

module gmb_fp_from_int48
  import gmb_slv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [SlvCorDataWidth-1:0] in_word,
    input  logic [    SlvExpWidth-1:0] in_scale,
    output logic                       out_valid,
    output fp_t                        out_result
);

  localparam int unsigned Latency = 3;
  localparam int unsigned WordWidth = SlvCorDataWidth;
  localparam int unsigned TailWidth = WordWidth - FpMantWidth;
  localparam logic [FpExpWidth-1:0] TopExponent = FpExpWidth'(FpBias + WordWidth - 1);

  typedef logic [FpExpWidth-1:0] exp_calc_t;

  logic        [         Latency-1:0] valid_q;

  // Magnitude
  logic                               sign_s1_q;
  logic        [     SlvExpWidth-1:0] scale_s1_q;
  logic        [       WordWidth-1:0] magnitude_s1_q;

  // Normalize
  logic        [FpNormCountWidth-1:0] leading_zeros;
  logic                               sign_s2_q;
  logic                               zero_s2_q;
  exp_calc_t                          exp_s2_q;
  logic        [       WordWidth-1:0] norm_s2_q;

  // Round and pack
  fp_rounded_t                        rounded;
  fp_t                                packed_result;
  fp_t                                result_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sign_s1_q      <= in_word[WordWidth-1];
      scale_s1_q     <= in_scale;
      magnitude_s1_q <= in_word[WordWidth-1] ? -in_word : in_word;
    end
  end

  assign leading_zeros = fp_leading_zeros(magnitude_s1_q);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      sign_s2_q <= sign_s1_q;
      zero_s2_q <= (magnitude_s1_q == '0);
      exp_s2_q  <= TopExponent - exp_calc_t'(leading_zeros) - exp_calc_t'(scale_s1_q);
      norm_s2_q <= magnitude_s1_q << leading_zeros;
    end
  end

  // The exponent stays within 64 .. 175, so the pack neither flushes nor overflows
  assign rounded = fp_round(
      fp_exp_t'(exp_s2_q),
      norm_s2_q[WordWidth-1-:FpMantWidth],
      norm_s2_q[TailWidth-1],
      |norm_s2_q[TailWidth-2:0]
  );

  always_comb begin
    if (zero_s2_q) begin
      packed_result = '0;
    end else begin
      packed_result = fp_pack(sign_s2_q, rounded);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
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
