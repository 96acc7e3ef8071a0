// Matrix datapath: one output tone every two cycles
//
// A tone's reads return two cycles after its issue and are held for its two
// cycles. Lane 0 forms the terms 0 and 2 and lane 1 forms term 1 and then
// y_i times one (0x4000), so the sum carries y_i scaled by 2^14 and one shift
// gives the rounded result. The real products of both cycles are added in
// carry-save form and the one carry-propagate add is split over two stages.
// Upstream tones that form a sync error read their direct-path estimate and
// pattern byte six cycles after the issue, so the error is formed the cycle
// the output tone is ready.

module gmb_vec_matrix_path
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PART_WIDTH = VecUsPartWidth,
    parameter int unsigned USER_WIDTH = VecUsUserWidth,
    parameter bit          UPSTREAM   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Tone issued this cycle, with its reads
    input logic                    issue_valid,
    input logic [VecLineWidth-1:0] issue_line,
    input logic [  USER_WIDTH-1:0] issue_user,
    input logic                    issue_last,
    input logic                    issue_compute,
    input logic [    VecTerms-1:0] issue_term_en,
    input logic                    issue_error,
    input logic                    issue_done,
    input logic [VecToneWidth-1:0] issue_tone,
    input logic                    issue_pilot,

    input logic [   VecLines-1:0][2*PART_WIDTH-1:0] buf_mat_rd_data,
    input logic [VecRowWidth-1:0]                   coef_mat_rd_data,

    // Direct-path and pattern reads of sync tones
    output logic                                    mat_diag_rd_valid,
    output logic              [VecRowAddrWidth-1:0] mat_diag_rd_row,
    input  gmb_vec_diag_row_t                       diag_mat_rd_data,
    output logic                                    mat_pat_rd_valid,
    output logic              [   VecToneWidth-1:0] mat_pat_rd_tone,
    input  logic              [VecPatternWidth-1:0] pat_mat_rd_data,

    // Results
    output logic                    path_out_valid,
    output logic [2*PART_WIDTH-1:0] path_out_data,
    output logic [VecLineWidth-1:0] path_out_line,
    output logic [  USER_WIDTH-1:0] path_out_user,
    output logic                    path_out_last,
    output logic                    path_out_sat,

    output logic                       mat_upd_err_valid,
    output logic [VecRowAddrWidth-1:0] mat_upd_err_row,
    output logic [VecSyncErrWidth-1:0] mat_upd_err_data,
    output logic                       path_done
);

  localparam int unsigned Stages = 13;
  localparam int unsigned ProductWidth = PART_WIDTH + VecCoefWidth;
  localparam int unsigned Products = 4;
  localparam int unsigned AccWidth = ProductWidth + 3;
  localparam int unsigned LowWidth = AccWidth / 2;
  localparam int unsigned HighWidth = AccWidth - LowWidth;
  localparam int unsigned WideWidth = AccWidth - VecCoefFracBits;
  localparam int unsigned ErrPartWidth = VecUsPartWidth;
  localparam int unsigned TermWidth = VecDiagPartWidth + 1;
  localparam int unsigned ErrWideWidth = VecDiagPartWidth + 3;
  localparam logic signed [VecCoefWidth-1:0] CoefOne = VecCoefWidth'(1 << VecCoefFracBits);

  // Each tone inverts four products of its real part, and every inversion
  // needs a one added back. The rounding half goes in with them.
  localparam logic [AccWidth-1:0] RoundHalf = AccWidth'(1) << (VecCoefFracBits - 1);
  localparam logic [AccWidth-1:0] OffsetRe = RoundHalf + AccWidth'(4);
  localparam logic [AccWidth-1:0] OffsetIm = RoundHalf;
  localparam logic signed [PART_WIDTH-1:0] PartMax = {1'b0, {(PART_WIDTH - 1) {1'b1}}};
  localparam logic signed [PART_WIDTH-1:0] PartMin = {1'b1, {(PART_WIDTH - 1) {1'b0}}};
  localparam logic signed [ErrPartWidth-1:0] ErrMax = {1'b0, {(ErrPartWidth - 1) {1'b1}}};
  localparam logic signed [ErrPartWidth-1:0] ErrMin = {1'b1, {(ErrPartWidth - 1) {1'b0}}};

  // Stage of the diag and pattern reads, their data, the result and the error
  localparam int unsigned DiagIssueStage = 6;
  localparam int unsigned DiagDataStage = DiagIssueStage + VecDiagReadLatency;
  localparam int unsigned ResultStage = 11;
  localparam int unsigned ErrorStage = 13;

  typedef struct packed {
    logic [VecLineWidth-1:0] line;
    logic [USER_WIDTH-1:0]   user;
    logic                    last;
    logic                    compute;
    logic [VecTerms-1:0]     term_en;
    logic                    error;
    logic                    done;
    logic [VecToneWidth-1:0] tone;
    logic                    pilot;
  } tone_meta_t;

  typedef struct packed {
    logic [AccWidth-1:0] sums;
    logic [AccWidth-1:0] carries;
  } carry_save_t;

  typedef struct packed {
    logic                 low_carry;
    logic [LowWidth-1:0]  low;
    logic [HighWidth-1:0] high_sum;
    logic [HighWidth-1:0] high_carry;
  } split_sum_t;

  // Three rows to two
  function automatic carry_save_t compress(input logic [AccWidth-1:0] first,
                                           input logic [AccWidth-1:0] second,
                                           input logic [AccWidth-1:0] third);
    logic [AccWidth-1:0] majority;
    majority = (first & second) | (first & third) | (second & third);
    compress.sums = first ^ second ^ third;
    compress.carries = majority << 1;
  endfunction

  // Five rows to two
  function automatic carry_save_t compress_five(
      input logic [AccWidth-1:0] row0, input logic [AccWidth-1:0] row1,
      input logic [AccWidth-1:0] row2, input logic [AccWidth-1:0] row3,
      input logic [AccWidth-1:0] row4);
    carry_save_t first;
    carry_save_t second;
    first = compress(row0, row1, row2);
    second = compress(first.sums, first.carries, row3);
    compress_five = compress(second.sums, second.carries, row4);
  endfunction

  // Six rows to two
  function automatic carry_save_t compress_six(
      input logic [AccWidth-1:0] row0, input logic [AccWidth-1:0] row1,
      input logic [AccWidth-1:0] row2, input logic [AccWidth-1:0] row3,
      input logic [AccWidth-1:0] row4, input logic [AccWidth-1:0] row5);
    carry_save_t first;
    carry_save_t second;
    carry_save_t third;
    first = compress(row0, row1, row2);
    second = compress(row3, row4, row5);
    third = compress(first.sums, first.carries, second.sums);
    compress_six = compress(third.sums, third.carries, second.carries);
  endfunction

  // Low half of the carry-propagate add, high halves held
  function automatic split_sum_t add_low(input carry_save_t operand);
    logic [LowWidth:0] low;
    low = {1'b0, operand.sums[LowWidth-1:0]} + {1'b0, operand.carries[LowWidth-1:0]};
    add_low.low_carry = low[LowWidth];
    add_low.low = low[LowWidth-1:0];
    add_low.high_sum = operand.sums[AccWidth-1:LowWidth];
    add_low.high_carry = operand.carries[AccWidth-1:LowWidth];
  endfunction

  function automatic logic [AccWidth-1:0] add_high(input split_sum_t operand);
    logic [HighWidth-1:0] high;
    high = operand.high_sum + operand.high_carry + HighWidth'(operand.low_carry);
    add_high = {high, operand.low};
  endfunction

  logic                                             valid_q       [1:Stages];
  tone_meta_t                                       meta_q        [1:Stages];
  tone_meta_t                                       meta_in;

  // Held reads of the tone
  logic signed [  PART_WIDTH-1:0]                   tone_re_s3    [VecLines];
  logic signed [  PART_WIDTH-1:0]                   tone_im_s3    [VecLines];
  logic signed [VecCoefWidth-1:0]                   coef_re_s3    [VecTerms];
  logic signed [VecCoefWidth-1:0]                   coef_im_s3    [VecTerms];

  // Lane operands
  logic signed [  PART_WIDTH-1:0]                   lane_tone_re_q[       2];
  logic signed [  PART_WIDTH-1:0]                   lane_tone_im_q[       2];
  logic signed [VecCoefWidth-1:0]                   lane_coef_re_q[       2];
  logic signed [VecCoefWidth-1:0]                   lane_coef_im_q[       2];
  logic        [    Products-1:0][ProductWidth-1:0] lane_product  [       2];
  logic        [VecLineWidth-1:0]                   term_line_s3  [VecTerms];

  // Sums
  logic        [    AccWidth-1:0]                   row_re        [       4];
  logic        [    AccWidth-1:0]                   row_im        [       4];
  carry_save_t                                      pair_re_s7;
  carry_save_t                                      pair_im_s7;
  carry_save_t                                      tone_re_s8;
  carry_save_t                                      tone_im_s8;
  split_sum_t                                       split_re_s9;
  split_sum_t                                       split_im_s9;
  logic signed [    AccWidth-1:0]                   acc_re_s10;
  logic signed [    AccWidth-1:0]                   acc_im_s10;
  logic signed [   WideWidth-1:0]                   wide_re;
  logic signed [   WideWidth-1:0]                   wide_im;
  logic signed [  PART_WIDTH-1:0]                   z_re_s11;
  logic signed [  PART_WIDTH-1:0]                   z_im_s11;
  logic                                             clamp_re;
  logic                                             clamp_im;
  logic                                             sat_s11;
  logic                                             unused_low;

  assign meta_in = '{
          line: issue_line,
          user: issue_user,
          last: issue_last,
          compute: issue_compute,
          term_en: issue_term_en,
          error: issue_error && UPSTREAM,
          done: issue_done && UPSTREAM,
          tone: issue_tone,
          pilot: issue_pilot
      };

  // Tone pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= Stages; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= issue_valid;
      for (int unsigned stage = 2; stage <= Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      meta_q[1] <= meta_in;
    end
    for (int unsigned stage = 2; stage <= Stages; stage++) begin
      if (valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Capture the reads
  // Coefficients of terms that do not count are zeroed here, so a tone that
  // passes unchanged goes through the same sums with only its own term.
  always_ff @(posedge clk) begin
    if (valid_q[VecBufferReadLatency]) begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        tone_re_s3[line] <= buf_mat_rd_data[line][PART_WIDTH-1:0];
        tone_im_s3[line] <= buf_mat_rd_data[line][2*PART_WIDTH-1:PART_WIDTH];
      end
      for (int unsigned term = 0; term < VecTerms; term++) begin
        if (meta_q[VecBufferReadLatency].compute
            && meta_q[VecBufferReadLatency].term_en[term]) begin
          coef_re_s3[term] <= coef_mat_rd_data[term*VecTermWidth+:VecCoefWidth];
          coef_im_s3[term] <= coef_mat_rd_data[term*VecTermWidth+VecCoefWidth+:VecCoefWidth];
        end else begin
          coef_re_s3[term] <= '0;
          coef_im_s3[term] <= '0;
        end
      end
    end
  end

  for (genvar term = 0; term < VecTerms; term++) begin : g_term_line
    assign term_line_s3[term] = term_line(meta_q[3].line, VecTermIndexWidth'(term));
  end

  // Lane operands
  // The first cycle of a tone feeds terms 0 and 1, the second term 2 and the
  // tone's own part times one.
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      lane_tone_re_q[0] <= tone_re_s3[term_line_s3[0]];
      lane_tone_im_q[0] <= tone_im_s3[term_line_s3[0]];
      lane_coef_re_q[0] <= coef_re_s3[0];
      lane_coef_im_q[0] <= coef_im_s3[0];
      lane_tone_re_q[1] <= tone_re_s3[term_line_s3[1]];
      lane_tone_im_q[1] <= tone_im_s3[term_line_s3[1]];
      lane_coef_re_q[1] <= coef_re_s3[1];
      lane_coef_im_q[1] <= coef_im_s3[1];
    end else begin
      lane_tone_re_q[0] <= tone_re_s3[term_line_s3[2]];
      lane_tone_im_q[0] <= tone_im_s3[term_line_s3[2]];
      lane_coef_re_q[0] <= coef_re_s3[2];
      lane_coef_im_q[0] <= coef_im_s3[2];
      lane_tone_re_q[1] <= tone_re_s3[meta_q[4].line];
      lane_tone_im_q[1] <= tone_im_s3[meta_q[4].line];
      lane_coef_re_q[1] <= CoefOne;
      lane_coef_im_q[1] <= '0;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    gmb_vec_matrix_cmul #(
        .PART_WIDTH(PART_WIDTH),
        .COEF_WIDTH(VecCoefWidth)
    ) u_cmul (
        .clk    (clk),
        .tone_re(lane_tone_re_q[lane]),
        .tone_im(lane_tone_im_q[lane]),
        .coef_re(lane_coef_re_q[lane]),
        .coef_im(lane_coef_im_q[lane]),
        .product(lane_product[lane])
    );
  end

  // Rows of the sums, the products subtracted in the real part inverted
  for (genvar lane = 0; lane < 2; lane++) begin : g_rows
    assign row_re[2*lane]   = AccWidth'($signed(lane_product[lane][0]));
    assign row_re[2*lane+1] = ~AccWidth'($signed(lane_product[lane][1]));
    assign row_im[2*lane]   = AccWidth'($signed(lane_product[lane][2]));
    assign row_im[2*lane+1] = AccWidth'($signed(lane_product[lane][3]));
  end

  // Terms 0 and 1
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      pair_re_s7 <= compress_five(row_re[0], row_re[1], row_re[2], row_re[3], OffsetRe);
      pair_im_s7 <= compress_five(row_im[0], row_im[1], row_im[2], row_im[3], OffsetIm);
    end
  end

  // Term 2 and the own part
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      tone_re_s8 <= compress_six(
          pair_re_s7.sums, pair_re_s7.carries, row_re[0], row_re[1], row_re[2], row_re[3]
      );
      tone_im_s8 <= compress_six(
          pair_im_s7.sums, pair_im_s7.carries, row_im[0], row_im[1], row_im[2], row_im[3]
      );
    end
  end

  // Carry-propagate add, low half first
  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      split_re_s9 <= add_low(tone_re_s8);
      split_im_s9 <= add_low(tone_im_s8);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      acc_re_s10 <= add_high(split_re_s9);
      acc_im_s10 <= add_high(split_im_s9);
    end
  end

  // Shift and saturate
  assign unused_low = ^{acc_re_s10[VecCoefFracBits-1:0], acc_im_s10[VecCoefFracBits-1:0]};
  assign wide_re = acc_re_s10[AccWidth-1:VecCoefFracBits];
  assign wide_im = acc_im_s10[AccWidth-1:VecCoefFracBits];
  assign clamp_re = (wide_re > WideWidth'(PartMax)) || (wide_re < WideWidth'(PartMin));
  assign clamp_im = (wide_im > WideWidth'(PartMax)) || (wide_im < WideWidth'(PartMin));

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      z_re_s11 <= (wide_re > WideWidth'(PartMax)) ? PartMax :
          (wide_re < WideWidth'(PartMin)) ? PartMin : wide_re[PART_WIDTH-1:0];
      z_im_s11 <= (wide_im > WideWidth'(PartMax)) ? PartMax :
          (wide_im < WideWidth'(PartMin)) ? PartMin : wide_im[PART_WIDTH-1:0];
    end
  end

  // Clamped tone, counted only when it is sent
  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      sat_s11 <= meta_q[10].compute && (clamp_re || clamp_im);
    end
  end

  // Output tone
  assign path_out_valid = valid_q[ResultStage];
  assign path_out_data  = {z_im_s11, z_re_s11};
  assign path_out_line  = meta_q[ResultStage].line;
  assign path_out_user  = meta_q[ResultStage].user;
  assign path_out_last  = meta_q[ResultStage].last;
  assign path_out_sat   = sat_s11;

  // Upstream sync errors
  if (UPSTREAM) begin : g_error
    logic                               diag_rd_valid_q;
    logic        [ VecRowAddrWidth-1:0] diag_rd_row_q;
    logic signed [VecDiagPartWidth-1:0] diag_re_s9;
    logic signed [VecDiagPartWidth-1:0] diag_im_s9;
    logic                               sign_re_s9;
    logic                               sign_im_s9;
    logic signed [       TermWidth-1:0] term_re_s10     [2];
    logic signed [       TermWidth-1:0] term_im_s10     [2];
    logic signed [    ErrWideWidth-1:0] minus_dx_re_s11;
    logic signed [    ErrWideWidth-1:0] minus_dx_im_s11;
    logic signed [    ErrWideWidth-1:0] err_re_s12;
    logic signed [    ErrWideWidth-1:0] err_im_s12;
    logic                               err_valid_q;
    logic        [ VecRowAddrWidth-1:0] err_row_q;
    logic signed [    ErrPartWidth-1:0] err_re_q;
    logic signed [    ErrPartWidth-1:0] err_im_q;
    logic                               done_q;
    logic                               unused_recip;

    assign unused_recip = ^{
            diag_mat_rd_data.r_valid,
            diag_mat_rd_data.r_exp,
            diag_mat_rd_data.r_re,
            diag_mat_rd_data.r_im
        };

    // Reads, six cycles after the tone's issue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        diag_rd_valid_q <= 1'b0;
      end else begin
        diag_rd_valid_q <= valid_q[DiagIssueStage-1] && meta_q[DiagIssueStage-1].error;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[DiagIssueStage-1]) begin
        diag_rd_row_q <= {meta_q[DiagIssueStage-1].tone, meta_q[DiagIssueStage-1].line};
      end
    end

    assign mat_diag_rd_valid = diag_rd_valid_q;
    assign mat_diag_rd_row   = diag_rd_row_q;
    assign mat_pat_rd_valid  = diag_rd_valid_q;
    assign mat_pat_rd_tone   = diag_rd_row_q[VecRowAddrWidth-1:VecLineWidth];

    // Capture D and the signs of x, where a set bit means -1
    always_ff @(posedge clk) begin
      if (valid_q[DiagDataStage]) begin
        diag_re_s9 <= diag_mat_rd_data.d_re;
        diag_im_s9 <= diag_mat_rd_data.d_im;
        sign_re_s9 <= meta_q[DiagDataStage].pilot ^ pat_mat_rd_data[2*meta_q[DiagDataStage].line];
        sign_im_s9 <= meta_q[DiagDataStage].pilot ^ pat_mat_rd_data[2*meta_q[DiagDataStage].line+1];
      end
    end

    // Terms of -D x
    always_ff @(posedge clk) begin
      if (valid_q[DiagDataStage+1]) begin
        term_re_s10[0] <= sign_re_s9 ? TermWidth'(diag_re_s9) : -TermWidth'(diag_re_s9);
        term_re_s10[1] <= sign_im_s9 ? -TermWidth'(diag_im_s9) : TermWidth'(diag_im_s9);
        term_im_s10[0] <= sign_im_s9 ? TermWidth'(diag_re_s9) : -TermWidth'(diag_re_s9);
        term_im_s10[1] <= sign_re_s9 ? TermWidth'(diag_im_s9) : -TermWidth'(diag_im_s9);
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[DiagDataStage+2]) begin
        minus_dx_re_s11 <= ErrWideWidth'(term_re_s10[0]) + ErrWideWidth'(term_re_s10[1]);
        minus_dx_im_s11 <= ErrWideWidth'(term_im_s10[0]) + ErrWideWidth'(term_im_s10[1]);
      end
    end

    // z - D x
    always_ff @(posedge clk) begin
      if (valid_q[ResultStage]) begin
        err_re_s12 <= ErrWideWidth'(z_re_s11) + minus_dx_re_s11;
        err_im_s12 <= ErrWideWidth'(z_im_s11) + minus_dx_im_s11;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_valid_q <= 1'b0;
        done_q      <= 1'b0;
      end else begin
        err_valid_q <= valid_q[ErrorStage-1] && meta_q[ErrorStage-1].error;
        done_q      <= valid_q[ErrorStage] && meta_q[ErrorStage].done;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[ErrorStage-1]) begin
        err_row_q <= {meta_q[ErrorStage-1].tone, meta_q[ErrorStage-1].line};
        err_re_q <= (err_re_s12 > ErrWideWidth'(ErrMax)) ? ErrMax :
            (err_re_s12 < ErrWideWidth'(ErrMin)) ? ErrMin : err_re_s12[ErrPartWidth-1:0];
        err_im_q <= (err_im_s12 > ErrWideWidth'(ErrMax)) ? ErrMax :
            (err_im_s12 < ErrWideWidth'(ErrMin)) ? ErrMin : err_im_s12[ErrPartWidth-1:0];
      end
    end

    assign mat_upd_err_valid = err_valid_q;
    assign mat_upd_err_row   = err_row_q;
    assign mat_upd_err_data  = {err_im_q, err_re_q};
    assign path_done         = done_q;

  end else begin : g_no_error
    logic                       unused_diag;
    logic [VecPatternWidth-1:0] unused_pattern;

    assign unused_diag       = ^diag_mat_rd_data;
    assign unused_pattern    = pat_mat_rd_data;
    assign mat_diag_rd_valid = 1'b0;
    assign mat_diag_rd_row   = '0;
    assign mat_pat_rd_valid  = 1'b0;
    assign mat_pat_rd_tone   = '0;
    assign mat_upd_err_valid = 1'b0;
    assign mat_upd_err_row   = '0;
    assign mat_upd_err_data  = '0;
    assign path_done         = 1'b0;
  end

endmodule
