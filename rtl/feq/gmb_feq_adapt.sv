// Coefficient and accumulator updates of the FEQ
//
// Every tone that a symbol's flags mark for an update keeps the words it read
// at stage 0 in a small slot buffer. Training sums are formed at stage 1.
// From the pipeline's error and decision at stage 22 we form the LMS step and
// the error power, and the training path hands in initial coefficients. All
// writes leave at stage 35, the second cycle of the tone's slot.

module gmb_feq_adapt
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input gmb_feq_line_cfg_t [NUM_LINES-1:0] ctl_feq_cfg,

    // Tone start and the words it read
    input logic          tone_issue,
    input gmb_feq_tone_t tone,
    input gmb_feq_coef_t tbl_coef,
    input gmb_feq_acc_t  tbl_acc,

    // Error and decision of data tones
    input logic                              beat_valid,
    input gmb_feq_beat_t                     beat,
    input logic          [DecisionWidth-1:0] beat_d_re,
    input logic          [DecisionWidth-1:0] beat_d_im,

    // Write-back
    output logic                               write_coef,
    output logic                               write_acc,
    output logic          [     LineWidth-1:0] write_line,
    output logic          [ToneIndexWidth-1:0] write_index,
    output gmb_feq_coef_t                      write_coef_data,
    output gmb_feq_acc_t                       write_acc_data,
    output logic                               done_valid,
    output gmb_feq_done_t                      done
);

  // Stage in which each group of flops holds the tone
  localparam int unsigned StageRead = 1;
  localparam int unsigned StageError = 22;
  localparam int unsigned StageErrorProduct = StageError + 1;
  localparam int unsigned StageErrorSum = StageErrorProduct + 1;
  localparam int unsigned StageStepLength = StageErrorSum + 1;
  localparam int unsigned StageStep = StageStepLength + 1;
  localparam int unsigned StageMultiply = StageErrorSum + 1;
  localparam int unsigned StageUpdateProduct = StageMultiply + 4;
  localparam int unsigned StageUpdateLow = StageUpdateProduct + 1;
  localparam int unsigned StageUpdate = StageUpdateLow + 1;
  localparam int unsigned StageRounded = StageUpdate + 1;
  localparam int unsigned StageDifference = StageRounded + 1;
  localparam int unsigned StageSaturated = StageDifference + 1;
  localparam int unsigned StageWrite = StageSaturated + 1;

  // Tones start every second cycle at most, so 18 slots cover a tone from
  // its read at stage 1 to its last buffer read at stage 34.
  localparam int unsigned Slots = 18;
  localparam int unsigned SlotWidth = $clog2(Slots);

  localparam int unsigned ErrorProductWidth = ErrWidth + DecisionWidth;
  localparam int unsigned SquareWidth = 2 * DecisionWidth;
  localparam int unsigned ErrorSumWidth = ErrorProductWidth + 1;
  localparam int unsigned DecisionPowerWidth = SquareWidth;
  localparam int unsigned ErrorPowerWidth = 2 * ErrWidth;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned UpdateProductWidth = ErrorSumWidth + FeqCoefWidth;
  localparam int unsigned UpdateWidth = UpdateProductWidth + 1;
  localparam int unsigned UpdateLowWidth = UpdateProductWidth / 2;
  localparam int unsigned UpdateHighWidth = UpdateWidth - UpdateLowWidth;
  localparam int unsigned StepWidth = CoefExtWidth + 2;
  localparam int unsigned DifferenceWidth = StepWidth + 2;
  localparam int unsigned DifferenceLowWidth = DifferenceWidth / 2;
  localparam int unsigned DifferenceHighWidth = DifferenceWidth - DifferenceLowWidth;
  localparam int unsigned WideWidth = 64;
  localparam int signed StepOffset = 2;
  localparam logic [FeqCoefWidth-1:0] GrowLimit = FeqCoefWidth'(1 << 14);
  localparam logic [FeqCoefWidth-1:0] ShrinkLimit = FeqCoefWidth'(1 << 16);
  localparam logic [FeqExpWidth-1:0] ShiftMax = '1;
  localparam logic [PowerWidth-1:0] PowerMax = '1;

  typedef struct packed {
    logic [LineWidth-1:0]      line;
    logic [ToneIndexWidth-1:0] index;
    logic                      last;
    gmb_feq_flags_t            flags;
    logic [SlotWidth-1:0]      slot;
  } side_t;

  typedef struct packed {
    gmb_feq_coef_t coef;
    gmb_feq_acc_t  acc;
  } slot_t;

  // A step beyond the coefficient's range saturates the update the same way
  // whatever its size, so it is clamped to keep the subtraction short.
  function automatic logic signed [StepWidth-1:0] clamp_step(
      input logic signed [UpdateWidth-1:0] step);
    return StepWidth'(feq_saturate(WideWidth'(step), StepWidth));
  endfunction

  function automatic logic [FeqCoefWidth-1:0] top_magnitude(
      input logic signed [FeqCoefWidth-1:0] top);
    return top[FeqCoefWidth-1] ? FeqCoefWidth'(-top) : FeqCoefWidth'(top);
  endfunction

  logic          [                StageWrite:1] valid_q;
  side_t         [                StageWrite:1] side_q;
  slot_t                                        slot_q            [                       Slots];
  logic          [               SlotWidth-1:0] slot_next_q;
  logic          [            FeqCoefWidth-1:0] slot_top_re;
  logic          [            FeqCoefWidth-1:0] slot_top_im;
  gmb_feq_coef_t                                slot_coef;
  gmb_feq_acc_t                                 slot_acc;
  gmb_feq_acc_t                                 slot_acc_q;
  logic          [                PowerWidth:0] power_sum_q;
  logic signed   [               ToneWidth-1:0] y_re_q;
  logic signed   [               ToneWidth-1:0] y_im_q;
  gmb_feq_acc_t                                 acc_next;
  logic          [       FeqTrainLog2Width-1:0] read_log2;
  logic          [       FeqScaleMantWidth-1:0] read_mant;
  logic          [        FeqScaleExpWidth-1:0] read_exp;

  // Error path
  logic signed   [       ErrorProductWidth-1:0] product_er_dr_q;
  logic signed   [       ErrorProductWidth-1:0] product_ei_di_q;
  logic signed   [       ErrorProductWidth-1:0] product_ei_dr_q;
  logic signed   [       ErrorProductWidth-1:0] product_er_di_q;
  logic          [             SquareWidth-1:0] square_dr_q;
  logic          [             SquareWidth-1:0] square_di_q;
  logic          [         ErrorPowerWidth-1:0] square_er_q;
  logic          [         ErrorPowerWidth-1:0] square_ei_q;
  logic signed   [           ErrorSumWidth-1:0] p_re_q            [ StageMultiply:StageErrorSum];
  logic signed   [           ErrorSumWidth-1:0] p_im_q            [ StageMultiply:StageErrorSum];
  logic          [      DecisionPowerWidth-1:0] decision_power_q;
  logic          [           ErrorPowerWidth:0] error_power_q     [StageSaturated:StageErrorSum];
  logic          [StageWrite:StageErrorProduct] loaded_q;
  logic          [              ShiftWidth-1:0] decision_length_q;
  logic          [              ShiftWidth-1:0] step_shift_q      [    StageRounded-1:StageStep];
  logic signed   [            FeqCoefWidth-1:0] c_top_re_q;
  logic signed   [            FeqCoefWidth-1:0] c_top_im_q;

  // LMS update
  logic          [      UpdateProductWidth-1:0] product_cr_pr;
  logic          [      UpdateProductWidth-1:0] product_ci_pi;
  logic          [      UpdateProductWidth-1:0] product_cr_pi;
  logic          [      UpdateProductWidth-1:0] product_ci_pr;
  logic          [            UpdateLowWidth:0] g_re_low_q;
  logic          [            UpdateLowWidth:0] g_im_low_q;
  logic signed   [         UpdateHighWidth-1:0] cr_pr_high_q;
  logic signed   [         UpdateHighWidth-1:0] ci_pi_high_q;
  logic signed   [         UpdateHighWidth-1:0] cr_pi_high_q;
  logic signed   [         UpdateHighWidth-1:0] ci_pr_high_q;
  logic          [         UpdateHighWidth-1:0] g_re_high;
  logic          [         UpdateHighWidth-1:0] g_im_high;
  logic signed   [             UpdateWidth-1:0] g_re_q;
  logic signed   [             UpdateWidth-1:0] g_im_q;
  logic signed   [             UpdateWidth-1:0] g_re_half;
  logic signed   [             UpdateWidth-1:0] g_im_half;
  logic signed   [               StepWidth-1:0] step_re_q;
  logic signed   [               StepWidth-1:0] step_im_q;
  logic                                         round_re_q;
  logic                                         round_im_q;
  gmb_feq_coef_t                                coef_old_q        [ StageSaturated:StageRounded];
  logic signed   [         DifferenceWidth-1:0] difference_re_q;
  logic signed   [         DifferenceWidth-1:0] difference_im_q;
  logic signed   [            CoefExtWidth-1:0] saturated_re_q;
  logic signed   [            CoefExtWidth-1:0] saturated_im_q;
  logic          [            FeqCoefWidth-1:0] magnitude_re;
  logic          [            FeqCoefWidth-1:0] magnitude_im;
  logic          [            FeqCoefWidth-1:0] largest;
  logic          [             FeqExpWidth-1:0] shift;
  gmb_feq_coef_t                                coef_new_q;
  gmb_feq_acc_t                                 acc_new_q;

  // Training path
  logic                                         calc_valid;
  logic          [            FeqCoefWidth-1:0] calc_re;
  logic          [            FeqCoefWidth-1:0] calc_im;
  logic          [             FeqExpWidth-1:0] calc_shift;
  logic                                         calc_zeroed;
  logic                                         unused_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StageWrite-1:1], tone_issue};
    end
  end

  // Slot of each tone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_next_q <= '0;
    end else if (tone_issue) begin
      slot_next_q <= (slot_next_q == SlotWidth'(Slots - 1)) ? '0 : slot_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tone_issue) begin
      side_q[1].line  <= tone.line;
      side_q[1].index <= tone.index;
      side_q[1].last  <= tone.last;
      side_q[1].flags <= tone.flags;
      side_q[1].slot  <= slot_next_q;
      y_re_q          <= $signed(tone.y_re);
      y_im_q          <= $signed(tone.y_im);
    end
  end

  for (genvar stage = 2; stage <= StageWrite; stage++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // Training sums and the slot buffer
  always_comb begin
    acc_next = tbl_acc;
    if (side_q[StageRead].flags.train_sum) begin
      if (side_q[StageRead].flags.train_first) begin
        acc_next.re = AccSumWidth'(y_re_q);
        acc_next.im = AccSumWidth'(y_im_q);
      end else begin
        acc_next.re = tbl_acc.re + AccSumWidth'(y_re_q);
        acc_next.im = tbl_acc.im + AccSumWidth'(y_im_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageRead]) begin
      slot_q[side_q[StageRead].slot] <= '{coef: tbl_coef, acc: acc_next};
    end
  end

  // Initial coefficients of reference tones
  always_comb begin
    read_log2 = '0;
    read_mant = '0;
    read_exp  = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (side_q[StageRead].line == LineWidth'(line)) begin
        read_log2 = ctl_feq_cfg[line].train_log2;
        read_mant = ctl_feq_cfg[line].scale_mant;
        read_exp  = ctl_feq_cfg[line].scale_exp;
      end
    end
  end

  gmb_feq_train u_train (
      .clk        (clk),
      .rst_n      (rst_n),
      .calc_start (valid_q[StageRead] && side_q[StageRead].flags.train_calc),
      .calc_sum   (tbl_acc),
      .calc_x_re  (y_re_q),
      .calc_x_im  (y_im_q),
      .calc_log2  (read_log2),
      .calc_mant  (read_mant),
      .calc_exp   (read_exp),
      .calc_valid (calc_valid),
      .calc_re    (calc_re),
      .calc_im    (calc_im),
      .calc_shift (calc_shift),
      .calc_zeroed(calc_zeroed)
  );

  // E conj(D), |D|^2 and |E|^2
  always_ff @(posedge clk) begin
    if (valid_q[StageError]) begin
      product_er_dr_q <= $signed(beat.e_re) * $signed(beat_d_re);
      product_ei_di_q <= $signed(beat.e_im) * $signed(beat_d_im);
      product_ei_dr_q <= $signed(beat.e_im) * $signed(beat_d_re);
      product_er_di_q <= $signed(beat.e_re) * $signed(beat_d_im);
      square_dr_q <= SquareWidth'($signed(beat_d_re)) * SquareWidth'($signed(beat_d_re));
      square_di_q <= SquareWidth'($signed(beat_d_im)) * SquareWidth'($signed(beat_d_im));
      square_er_q <= ErrorPowerWidth'($signed(beat.e_re)) * ErrorPowerWidth'($signed(beat.e_re));
      square_ei_q <= ErrorPowerWidth'($signed(beat.e_im)) * ErrorPowerWidth'($signed(beat.e_im));
      loaded_q[StageErrorProduct] <= (beat.bits != '0);
    end
  end

  for (genvar stage = StageErrorProduct + 1; stage <= StageWrite; stage++) begin : g_loaded
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        loaded_q[stage] <= loaded_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageErrorProduct]) begin
      p_re_q[StageErrorSum] <= ErrorSumWidth'(product_er_dr_q) + ErrorSumWidth'(product_ei_di_q);
      p_im_q[StageErrorSum] <= ErrorSumWidth'(product_ei_dr_q) - ErrorSumWidth'(product_er_di_q);
      decision_power_q <= square_dr_q + square_di_q;
      error_power_q[StageErrorSum] <= (ErrorPowerWidth + 1)'(square_er_q) +
          (ErrorPowerWidth + 1)'(square_ei_q);
    end
  end

  for (genvar stage = StageErrorSum + 1; stage <= StageMultiply; stage++) begin : g_p
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        p_re_q[stage] <= p_re_q[stage-1];
        p_im_q[stage] <= p_im_q[stage-1];
      end
    end
  end

  for (genvar stage = StageErrorSum + 1; stage <= StageSaturated; stage++) begin : g_power
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        error_power_q[stage] <= error_power_q[stage-1];
      end
    end
  end

  // Slot buffer reads
  // Each read is an AND-OR over the slots, so an index past the last slot
  // gives zero instead of an undefined value.
  always_comb begin
    slot_top_re = '0;
    slot_top_im = '0;
    slot_coef   = '0;
    slot_acc    = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_top_re = slot_top_re | ({FeqCoefWidth{side_q[StageErrorSum].slot == SlotWidth'(slot)}} &
                                   slot_q[slot].coef.re[CoefExtWidth-1:GuardBits]);
      slot_top_im = slot_top_im | ({FeqCoefWidth{side_q[StageErrorSum].slot == SlotWidth'(slot)}} &
                                   slot_q[slot].coef.im[CoefExtWidth-1:GuardBits]);
      slot_coef = slot_coef | ({CoefEntryWidth{side_q[StageUpdate].slot == SlotWidth'(slot)}} &
                               slot_q[slot].coef);
      slot_acc = slot_acc | ({AccEntryWidth{side_q[StageRounded].slot == SlotWidth'(slot)}} &
                             slot_q[slot].acc);
    end
  end

  // Step shift s = L + STEP - 2, and the 18-bit view of C
  always_ff @(posedge clk) begin
    if (valid_q[StageErrorSum]) begin
      decision_length_q <= ShiftWidth'(bit_length(BitLengthInWidth'(decision_power_q)));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageStepLength]) begin
      step_shift_q[StageStep] <= ShiftWidth'(decision_length_q) +
          ShiftWidth'(side_q[StageStepLength].flags.step) - ShiftWidth'(StepOffset);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageErrorSum]) begin
      c_top_re_q <= slot_top_re;
      c_top_im_q <= slot_top_im;
    end
  end

  for (genvar stage = StageStep + 1; stage < StageRounded; stage++) begin : g_shift
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        step_shift_q[stage] <= step_shift_q[stage-1];
      end
    end
  end

  // G = C P with the 18-bit view of C
  // The products start one stage ahead of s, so that the sum of G can take
  // two stages and still be ready at StageUpdate with the write-back kept in
  // the second cycle of the slot.
  gmb_feq_mul #(
      .A_WIDTH(ErrorSumWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_cr_pr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageMultiply]),
      .mul_a      (p_re_q[StageMultiply]),
      .mul_b      (c_top_re_q),
      .mul_product(product_cr_pr)
  );

  gmb_feq_mul #(
      .A_WIDTH(ErrorSumWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_ci_pi (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageMultiply]),
      .mul_a      (p_im_q[StageMultiply]),
      .mul_b      (c_top_im_q),
      .mul_product(product_ci_pi)
  );

  gmb_feq_mul #(
      .A_WIDTH(ErrorSumWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_cr_pi (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageMultiply]),
      .mul_a      (p_im_q[StageMultiply]),
      .mul_b      (c_top_re_q),
      .mul_product(product_cr_pi)
  );

  gmb_feq_mul #(
      .A_WIDTH(ErrorSumWidth),
      .B_WIDTH(FeqCoefWidth)
  ) u_mul_ci_pr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageMultiply]),
      .mul_a      (p_re_q[StageMultiply]),
      .mul_b      (c_top_im_q),
      .mul_product(product_ci_pr)
  );

  // G in two halves, low half and its carry first
  always_ff @(posedge clk) begin
    if (valid_q[StageUpdateProduct]) begin
      g_re_low_q <= {1'b0, product_cr_pr[UpdateLowWidth-1:0]} +
          {1'b0, ~product_ci_pi[UpdateLowWidth-1:0]} + (UpdateLowWidth + 1)'(1);
      g_im_low_q <= {1'b0, product_cr_pi[UpdateLowWidth-1:0]} +
          {1'b0, product_ci_pr[UpdateLowWidth-1:0]};
      cr_pr_high_q <= UpdateHighWidth'($signed(product_cr_pr[UpdateProductWidth-1:UpdateLowWidth]));
      ci_pi_high_q <= UpdateHighWidth'($signed(product_ci_pi[UpdateProductWidth-1:UpdateLowWidth]));
      cr_pi_high_q <= UpdateHighWidth'($signed(product_cr_pi[UpdateProductWidth-1:UpdateLowWidth]));
      ci_pr_high_q <= UpdateHighWidth'($signed(product_ci_pr[UpdateProductWidth-1:UpdateLowWidth]));
    end
  end

  assign g_re_high = cr_pr_high_q + ~ci_pi_high_q +
      {(UpdateHighWidth - 1)'(0), g_re_low_q[UpdateLowWidth]};
  assign g_im_high = cr_pi_high_q + ci_pr_high_q +
      {(UpdateHighWidth - 1)'(0), g_im_low_q[UpdateLowWidth]};

  always_ff @(posedge clk) begin
    if (valid_q[StageUpdateLow]) begin
      g_re_q <= {g_re_high, g_re_low_q[UpdateLowWidth-1:0]};
      g_im_q <= {g_im_high, g_im_low_q[UpdateLowWidth-1:0]};
    end
  end

  // rs(G, s), as the shifted value plus the bit just below the cut
  assign g_re_half = g_re_q >>> (step_shift_q[StageUpdate] - 1'b1);
  assign g_im_half = g_im_q >>> (step_shift_q[StageUpdate] - 1'b1);

  always_ff @(posedge clk) begin
    if (valid_q[StageUpdate]) begin
      if (step_shift_q[StageUpdate] == '0) begin
        step_re_q  <= clamp_step(g_re_q);
        step_im_q  <= clamp_step(g_im_q);
        round_re_q <= 1'b0;
        round_im_q <= 1'b0;
      end else begin
        step_re_q  <= clamp_step(g_re_half >>> 1);
        step_im_q  <= clamp_step(g_im_half >>> 1);
        round_re_q <= g_re_half[0];
        round_im_q <= g_im_half[0];
      end
      coef_old_q[StageRounded] <= slot_coef;
    end
  end

  for (genvar stage = StageRounded + 1; stage <= StageSaturated; stage++) begin : g_coef_old
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        coef_old_q[stage] <= coef_old_q[stage-1];
      end
    end
  end

  // Cx' = sat34(Cx - rs(G, s)), as Cx + ~step + !round
  // The upper half is formed for both carries and picked by the lower half's
  // carry. Synthesis built the whole subtraction as one ripple chain, which
  // missed the clock.
  function automatic logic [DifferenceWidth-1:0] subtract_step(
      input logic [CoefExtWidth-1:0] coef, input logic signed [StepWidth-1:0] step,
      input logic round);
    logic [DifferenceWidth-1:0] coef_wide;
    logic [DifferenceWidth-1:0] step_inverted;
    logic [DifferenceLowWidth:0] low;
    logic [DifferenceHighWidth-1:0] high_plain;
    logic [DifferenceHighWidth-1:0] high_carry;
    coef_wide = DifferenceWidth'($signed(coef));
    step_inverted = ~DifferenceWidth'(step);
    low = {1'b0, coef_wide[DifferenceLowWidth-1:0]} +
        {1'b0, step_inverted[DifferenceLowWidth-1:0]} + (DifferenceLowWidth + 1)'(!round);
    high_plain = coef_wide[DifferenceWidth-1:DifferenceLowWidth] +
        step_inverted[DifferenceWidth-1:DifferenceLowWidth];
    high_carry = coef_wide[DifferenceWidth-1:DifferenceLowWidth] +
        step_inverted[DifferenceWidth-1:DifferenceLowWidth] + 1'b1;
    return {low[DifferenceLowWidth] ? high_carry : high_plain, low[DifferenceLowWidth-1:0]};
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[StageRounded]) begin
      difference_re_q <= subtract_step(coef_old_q[StageRounded].re, step_re_q, round_re_q);
      difference_im_q <= subtract_step(coef_old_q[StageRounded].im, step_im_q, round_im_q);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageDifference]) begin
      saturated_re_q <= CoefExtWidth'(feq_saturate(WideWidth'(difference_re_q), CoefExtWidth));
      saturated_im_q <= CoefExtWidth'(feq_saturate(WideWidth'(difference_im_q), CoefExtWidth));
    end
  end

  // Renormalization, one step of e at most
  assign magnitude_re = top_magnitude(saturated_re_q[CoefExtWidth-1:GuardBits]);
  assign magnitude_im = top_magnitude(saturated_im_q[CoefExtWidth-1:GuardBits]);
  assign largest = (magnitude_im > magnitude_re) ? magnitude_im : magnitude_re;
  assign shift = coef_old_q[StageSaturated].shift;

  always_ff @(posedge clk) begin
    if (valid_q[StageSaturated]) begin
      coef_new_q.re    <= saturated_re_q;
      coef_new_q.im    <= saturated_im_q;
      coef_new_q.shift <= shift;
      if (largest >= ShrinkLimit && shift != '0) begin
        coef_new_q.re    <= CoefExtWidth'((WideWidth'(saturated_re_q) + 1) >>> 1);
        coef_new_q.im    <= CoefExtWidth'((WideWidth'(saturated_im_q) + 1) >>> 1);
        coef_new_q.shift <= shift - 1'b1;
      end else if (largest < GrowLimit && shift != ShiftMax) begin
        coef_new_q.re    <= saturated_re_q <<< 1;
        coef_new_q.im    <= saturated_im_q <<< 1;
        coef_new_q.shift <= shift + 1'b1;
      end
    end
  end

  // Error power or training sum
  // The old word is read two stages early and the power sum formed one stage
  // early, so that the last stage only saturates. Tones are at least two
  // cycles apart, so the next tone loads slot_acc_q only at the end of the
  // cycle in which this one uses it at stage 34.
  always_ff @(posedge clk) begin
    if (valid_q[StageRounded]) begin
      slot_acc_q <= slot_acc;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageDifference]) begin
      power_sum_q <= (PowerWidth + 1)'(slot_acc_q[PowerWidth-1:0]) +
          (PowerWidth + 1)'(error_power_q[StageDifference]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageSaturated]) begin
      acc_new_q <= slot_acc_q;
      if (side_q[StageSaturated].flags.epower) begin
        if (side_q[StageSaturated].flags.epower_first) begin
          acc_new_q <= AccEntryWidth'(error_power_q[StageSaturated]);
        end else begin
          acc_new_q <= AccEntryWidth'(power_sum_q[PowerWidth] ? PowerMax :
                                      power_sum_q[PowerWidth-1:0]);
        end
      end
    end
  end

  // Write-back in the second cycle of the slot
  assign write_coef = valid_q[StageWrite] && (side_q[StageWrite].flags.train_calc ||
      (side_q[StageWrite].flags.adapt && loaded_q[StageWrite]));
  assign write_acc = valid_q[StageWrite] &&
      (side_q[StageWrite].flags.epower || side_q[StageWrite].flags.train_sum);
  assign write_line = side_q[StageWrite].line;
  assign write_index = side_q[StageWrite].index;
  assign write_acc_data = acc_new_q;

  always_comb begin
    write_coef_data = coef_new_q;
    if (side_q[StageWrite].flags.train_calc) begin
      write_coef_data.re    = {calc_re, GuardBits'(0)};
      write_coef_data.im    = {calc_im, GuardBits'(0)};
      write_coef_data.shift = calc_shift;
    end
  end

  assign done_valid = valid_q[StageWrite] && side_q[StageWrite].flags.writes;
  assign done.line = side_q[StageWrite].line;
  assign done.last = side_q[StageWrite].last;
  assign done.flags = side_q[StageWrite].flags;
  assign done.zeroed = side_q[StageWrite].flags.train_calc && calc_zeroed;

  // The pipeline's own valid and the beat's other fields are not needed here.
  assign unused_beat = ^{beat_valid, beat.last, beat.line, beat.index, beat.error, beat.z_re,
                         beat.z_im, calc_valid, tone.error, tone.phase, ctl_feq_cfg};

endmodule
