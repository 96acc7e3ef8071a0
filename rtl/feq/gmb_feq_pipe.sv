// Per-tone arithmetic of the FEQ
//
// A tone enters in the cycle that its coefficient and loading words are read
// and leaves 22 cycles later with Z and E. Every 32x18 and 24x18 product is
// split over two cycles on one 17x18 multiplier, which tones spaced two
// cycles apart allow. There is no stall, and the caller must keep room
// downstream for every tone that it starts.

module gmb_feq_pipe
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tone and table words, the words one cycle later
    input logic                              tone_valid,
    input gmb_feq_tone_t                     tone,
    input gmb_feq_coef_t                     tbl_coef,
    input logic          [LoadWordWidth-1:0] tbl_load_word,

    // Gain lookup
    output logic [   LineWidth-1:0] gain_line,
    output logic [   BitsWidth-1:0] gain_bits,
    input  logic [FeqGainWidth-1:0] gain_value,

    output logic                              beat_valid,
    output gmb_feq_beat_t                     beat,
    output logic          [DecisionWidth-1:0] beat_d_re,
    output logic          [DecisionWidth-1:0] beat_d_im
);

  // Stage of each step, counted from the cycle after the tone is accepted
  localparam int unsigned StageTable = 1;
  localparam int unsigned StageCoefMul = 2;
  localparam int unsigned StageCoefProduct = StageCoefMul + 4;
  localparam int unsigned StageCoefSum = StageCoefProduct + 1;
  localparam int unsigned StageShift = StageCoefSum + 1;
  localparam int unsigned StageGainMul = StageShift + 1;
  localparam int unsigned StageRotorLookup = StageGainMul + 1;
  localparam int unsigned StageGainProduct = StageGainMul + 4;
  localparam int unsigned StageRotorMul = StageGainProduct + 1;
  localparam int unsigned StageRotorProduct = StageRotorMul + 4;
  localparam int unsigned StageRotorSum = StageRotorProduct + 1;
  localparam int unsigned StageSlice = StageRotorSum + 1;
  localparam int unsigned StageOut = StageSlice + 2;

  localparam int unsigned CoefSumWidth = CoefProductWidth + 1;
  localparam int unsigned RotorSumWidth = RotorProductWidth + 2;
  localparam int unsigned WideWidth = 64;
  localparam logic signed [RotorSumWidth-1:0] RoundHalf = RotorSumWidth'(1 << (UnitShift - 1));

  typedef struct packed {
    logic [LineWidth-1:0]      line;
    logic [ToneIndexWidth-1:0] index;
    logic                      last;
    logic                      error;
    logic [BitsWidth-1:0]      bits;
    logic [FeqExpWidth-1:0]    shift;
    logic [PhaseWidth-1:0]     phase;
  } side_t;

  // Rounding right shift by 16 of an exact product, then saturation
  function automatic logic [StageWidth-1:0] scale_down(
      input logic signed [GainProductWidth-1:0] product);
    logic signed [WideWidth-1:0] rounded;
    rounded = WideWidth'(product) >>> UnitShift;
    if (product[UnitShift-1]) begin
      rounded = rounded + 1;
    end
    return StageWidth'(feq_saturate(rounded, StageWidth));
  endfunction

  logic          [  StageOut:StageTable] valid_q;
  side_t         [StageOut:StageCoefMul] side_q;
  gmb_feq_tone_t                         tone_q;
  side_t                                 side_entry;
  logic          [       PhaseWidth-1:0] phase_index;
  logic          [        BitsWidth-1:0] tone_bits;

  logic signed   [        ToneWidth-1:0] y_re_q;
  logic signed   [        ToneWidth-1:0] y_im_q;
  logic signed   [     FeqCoefWidth-1:0] c_re_q;
  logic signed   [     FeqCoefWidth-1:0] c_im_q;
  logic          [ CoefProductWidth-1:0] product_rr;
  logic          [ CoefProductWidth-1:0] product_ii;
  logic          [ CoefProductWidth-1:0] product_ri;
  logic          [ CoefProductWidth-1:0] product_ir;
  logic signed   [     CoefSumWidth-1:0] p_re_q;
  logic signed   [     CoefSumWidth-1:0] p_im_q;
  logic signed   [     CoefSumWidth-1:0] q_re;
  logic signed   [     CoefSumWidth-1:0] q_im;
  logic                                  round_re;
  logic                                  round_im;
  logic signed   [     CoefSumWidth-1:0] q_re_q;
  logic signed   [     CoefSumWidth-1:0] q_im_q;
  logic                                  round_re_q;
  logic                                  round_im_q;
  logic signed   [       StageWidth-1:0] u_re_q;
  logic signed   [       StageWidth-1:0] u_im_q;
  logic          [     FeqGainWidth-1:0] gain_q;
  logic          [ GainProductWidth-1:0] product_gain_re;
  logic          [ GainProductWidth-1:0] product_gain_im;
  logic signed   [       StageWidth-1:0] v_re_q;
  logic signed   [       StageWidth-1:0] v_im_q;
  logic          [       RotorWidth-1:0] rotor_cos;
  logic          [       RotorWidth-1:0] rotor_sin;
  logic          [RotorProductWidth-1:0] product_vr_cos;
  logic          [RotorProductWidth-1:0] product_vi_sin;
  logic          [RotorProductWidth-1:0] product_vi_cos;
  logic          [RotorProductWidth-1:0] product_vr_sin;
  logic signed   [    RotorSumWidth-1:0] x_re_q;
  logic signed   [    RotorSumWidth-1:0] x_im_q;
  logic          [          EqWidth-1:0] z_re_q          [StageSlice:StageOut];
  logic          [          EqWidth-1:0] z_im_q          [StageSlice:StageOut];
  logic          [         ErrWidth-1:0] slice_e_re;
  logic          [         ErrWidth-1:0] slice_e_im;
  logic                                  unused_tone;

  // Stage valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StageOut-1:StageTable], tone_valid};
    end
  end

  // Adaptation flags and the coefficient's guard bits are not used here
  assign unused_tone = ^{tone_q.flags, tbl_coef.re[GuardBits-1:0], tbl_coef.im[GuardBits-1:0]};

  // Tone as accepted
  always_ff @(posedge clk) begin
    if (tone_valid) begin
      tone_q <= tone;
    end
  end

  // Table words and rotor phase index
  assign tone_bits = tbl_load_word[tone_q.index[NibbleSelWidth-1:0]*BitsWidth+:BitsWidth];
  assign phase_index = tone_q.phase[SlopeWidth-1:PhaseFracWidth]
      + PhaseWidth'(tone_q.phase[PhaseFracWidth-1]);

  always_comb begin
    side_entry.line  = tone_q.line;
    side_entry.index = tone_q.index;
    side_entry.last  = tone_q.last;
    side_entry.error = tone_q.error;
    side_entry.bits  = tone_bits;
    side_entry.shift = tbl_coef.shift;
    side_entry.phase = phase_index;
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageTable]) begin
      side_q[StageCoefMul] <= side_entry;
      y_re_q               <= $signed(tone_q.y_re);
      y_im_q               <= $signed(tone_q.y_im);
      c_re_q               <= $signed(tbl_coef.re[CoefExtWidth-1:GuardBits]);
      c_im_q               <= $signed(tbl_coef.im[CoefExtWidth-1:GuardBits]);
    end
  end

  // Side fields follow their tone
  for (genvar stage = StageCoefMul + 1; stage <= StageOut; stage++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // Coefficient products
  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageCoefMul]),
      .mul_a      (y_re_q),
      .mul_b      (c_re_q),
      .mul_product(product_rr)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_ii (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageCoefMul]),
      .mul_a      (y_im_q),
      .mul_b      (c_im_q),
      .mul_product(product_ii)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_ri (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageCoefMul]),
      .mul_a      (y_re_q),
      .mul_b      (c_im_q),
      .mul_product(product_ri)
  );

  gmb_feq_mul #(
      .A_WIDTH(ToneWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_ir (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageCoefMul]),
      .mul_a      (y_im_q),
      .mul_b      (c_re_q),
      .mul_product(product_ir)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageCoefProduct]) begin
      p_re_q <= CoefSumWidth'($signed(product_rr)) - CoefSumWidth'($signed(product_ii));
      p_im_q <= CoefSumWidth'($signed(product_ri)) + CoefSumWidth'($signed(product_ir));
    end
  end

  // Rounding shift by the tone's exponent
  // The bit just below the cut is the rounding carry: (x + 2^(e-1)) >> e
  // equals (x >> e) plus bit e-1 of x.
  always_comb begin
    logic signed [CoefSumWidth-1:0] half_re;
    logic signed [CoefSumWidth-1:0] half_im;
    half_re  = p_re_q >>> (side_q[StageCoefSum].shift - 1'b1);
    half_im  = p_im_q >>> (side_q[StageCoefSum].shift - 1'b1);
    q_re     = p_re_q;
    q_im     = p_im_q;
    round_re = 1'b0;
    round_im = 1'b0;
    if (side_q[StageCoefSum].shift != '0) begin
      q_re     = half_re >>> 1;
      q_im     = half_im >>> 1;
      round_re = half_re[0];
      round_im = half_im[0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageCoefSum]) begin
      q_re_q     <= q_re;
      q_im_q     <= q_im;
      round_re_q <= round_re;
      round_im_q <= round_im;
    end
  end

  // Saturated U and the gain of the tone's loading
  assign gain_line = side_q[StageShift].line;
  assign gain_bits = side_q[StageShift].bits;

  always_ff @(posedge clk) begin
    if (valid_q[StageShift]) begin
      u_re_q <= StageWidth'(feq_saturate(WideWidth'(q_re_q) + WideWidth'(round_re_q), StageWidth));
      u_im_q <= StageWidth'(feq_saturate(WideWidth'(q_im_q) + WideWidth'(round_im_q), StageWidth));
      gain_q <= gain_value;
    end
  end

  // Gain products
  gmb_feq_mul #(
      .A_WIDTH(StageWidth),
      .B_WIDTH(FeqGainWidth)
  ) u_mul_gain_re (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageGainMul]),
      .mul_a      (u_re_q),
      .mul_b      (gain_q),
      .mul_product(product_gain_re)
  );

  gmb_feq_mul #(
      .A_WIDTH(StageWidth),
      .B_WIDTH(FeqGainWidth)
  ) u_mul_gain_im (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageGainMul]),
      .mul_a      (u_im_q),
      .mul_b      (gain_q),
      .mul_product(product_gain_im)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageGainProduct]) begin
      v_re_q <= scale_down(product_gain_re);
      v_im_q <= scale_down(product_gain_im);
    end
  end

  // Rotor
  gmb_feq_rotor u_rotor (
      .clk        (clk),
      .rst_n      (rst_n),
      .rotor_start(valid_q[StageRotorLookup]),
      .rotor_phase(side_q[StageRotorLookup].phase),
      .rotor_cos  (rotor_cos),
      .rotor_sin  (rotor_sin)
  );

  gmb_feq_mul #(
      .A_WIDTH(StageWidth),
      .B_WIDTH(RotorWidth)
  ) u_mul_vr_cos (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageRotorMul]),
      .mul_a      (v_re_q),
      .mul_b      (rotor_cos),
      .mul_product(product_vr_cos)
  );

  gmb_feq_mul #(
      .A_WIDTH(StageWidth),
      .B_WIDTH(RotorWidth)
  ) u_mul_vi_sin (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageRotorMul]),
      .mul_a      (v_im_q),
      .mul_b      (rotor_sin),
      .mul_product(product_vi_sin)
  );

  gmb_feq_mul #(
      .A_WIDTH(StageWidth),
      .B_WIDTH(RotorWidth)
  ) u_mul_vi_cos (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageRotorMul]),
      .mul_a      (v_im_q),
      .mul_b      (rotor_cos),
      .mul_product(product_vi_cos)
  );

  gmb_feq_mul #(
      .A_WIDTH(StageWidth),
      .B_WIDTH(RotorWidth)
  ) u_mul_vr_sin (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageRotorMul]),
      .mul_a      (v_re_q),
      .mul_b      (rotor_sin),
      .mul_product(product_vr_sin)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageRotorProduct]) begin
      x_re_q <= RotorSumWidth'($signed(
          product_vr_cos
      )) + RotorSumWidth'($signed(
          product_vi_sin
      )) + RoundHalf;
      x_im_q <= RotorSumWidth'($signed(
          product_vi_cos
      )) - RotorSumWidth'($signed(
          product_vr_sin
      )) + RoundHalf;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageRotorSum]) begin
      z_re_q[StageSlice] <= EqWidth'(feq_saturate(WideWidth'(x_re_q) >>> UnitShift, EqWidth));
      z_im_q[StageSlice] <= EqWidth'(feq_saturate(WideWidth'(x_im_q) >>> UnitShift, EqWidth));
    end
  end

  // Slicer, with Z carried alongside
  gmb_feq_slicer u_slicer (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_valid(valid_q[StageSlice]),
      .slice_z_re (z_re_q[StageSlice]),
      .slice_z_im (z_im_q[StageSlice]),
      .slice_bits (side_q[StageSlice].bits),
      .slice_e_re (slice_e_re),
      .slice_e_im (slice_e_im),
      .slice_d_re (beat_d_re),
      .slice_d_im (beat_d_im)
  );

  for (genvar stage = StageSlice + 1; stage <= StageOut; stage++) begin : g_z
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        z_re_q[stage] <= z_re_q[stage-1];
        z_im_q[stage] <= z_im_q[stage-1];
      end
    end
  end

  // Output beat
  assign beat_valid = valid_q[StageOut];

  always_comb begin
    beat.last  = side_q[StageOut].last;
    beat.line  = side_q[StageOut].line;
    beat.index = side_q[StageOut].index;
    beat.error = side_q[StageOut].error;
    beat.bits  = side_q[StageOut].bits;
    beat.e_im  = slice_e_im;
    beat.e_re  = slice_e_re;
    beat.z_im  = z_im_q[StageOut];
    beat.z_re  = z_re_q[StageOut];
  end

endmodule
