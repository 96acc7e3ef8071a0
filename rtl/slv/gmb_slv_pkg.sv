// Eigen-solver types, limits and binary32 fields

package gmb_slv_pkg;

  // Job limits
  localparam int unsigned SlvTapsMin = 8;
  localparam int unsigned SlvTapsMax = 32;
  localparam int unsigned SlvWindowMax = 128;
  localparam int unsigned SlvDelaysMax = 32;
  localparam int unsigned SlvQueueDepth = 4;

  localparam int unsigned SlvLineWidth = 2;
  localparam int unsigned SlvGenWidth = 4;
  localparam int unsigned SlvTapsWidth = 6;
  localparam int unsigned SlvWindowWidth = 8;
  localparam int unsigned SlvDelaysWidth = 6;
  localparam int unsigned SlvDelayWidth = 10;
  localparam int unsigned SlvDelayIndexWidth = 5;
  localparam int unsigned SlvExpWidth = 6;
  localparam int unsigned SlvTapScaleWidth = 9;
  localparam int unsigned SlvTapValueWidth = 18;

  // Correlation memory
  localparam int unsigned SlvCorDataWidth = 48;

  // binary32 fields
  localparam int unsigned FpWidth = 32;
  localparam int unsigned FpExpWidth = 8;
  localparam int unsigned FpFracWidth = 23;
  localparam int unsigned FpMantWidth = FpFracWidth + 1;
  localparam int unsigned FpBias = 127;
  localparam logic [FpExpWidth-1:0] FpExpMax = '1;
  localparam logic [FpWidth-1:0] FpQuietNan = 32'h7FC0_0000;

  // Signed exponent wide enough for every intermediate of the units
  localparam int unsigned FpExpCalcWidth = 11;

  typedef logic [FpWidth-1:0] fp_t;

  typedef struct packed {
    logic                   sign;
    logic [FpExpWidth-1:0]  exponent;
    logic [FpFracWidth-1:0] fraction;
  } fp_fields_t;

  // Operand classes after subnormals are read as zero
  typedef struct packed {
    logic is_zero;
    logic is_inf;
    logic is_nan;
  } fp_class_t;

  typedef enum logic [1:0] {
    SLV_OK         = 2'd0,
    SLV_COND       = 2'd1,
    SLV_ALL_FAILED = 2'd2,
    SLV_ABORTED    = 2'd3
  } slv_status_e;

  typedef struct packed {
    logic [SlvLineWidth-1:0]   line;
    logic [SlvGenWidth-1:0]    gen;
    logic [SlvTapsWidth-1:0]   taps;
    logic [SlvWindowWidth-1:0] window;
    logic [SlvDelaysWidth-1:0] delays;
    logic [SlvDelayWidth-1:0]  delay0;
    logic [SlvExpWidth-1:0]    cor_exp;
    logic [SlvExpWidth-1:0]    rxx_exp;
    logic [SlvExpWidth-1:0]    load_exp;
    logic [SlvExpWidth-1:0]    shift_exp;
    logic [SlvExpWidth-1:0]    pivot_exp;
    logic [SlvExpWidth-1:0]    iterations;
  } gmb_slv_job_t;

  // Job fields that the scalar steps and the result use
  typedef struct packed {
    logic [SlvLineWidth-1:0]   line;
    logic [SlvGenWidth-1:0]    gen;
    logic [SlvWindowWidth-1:0] window;
    logic [SlvDelayWidth-1:0]  delay0;
    logic [SlvExpWidth-1:0]    load_exp;
    logic [SlvExpWidth-1:0]    shift_exp;
    logic [SlvExpWidth-1:0]    pivot_exp;
  } slv_scalar_job_t;

  typedef struct packed {
    logic [SlvLineWidth-1:0]       line;
    logic [SlvGenWidth-1:0]        gen;
    slv_status_e                   status;
    logic [SlvDelayWidth-1:0]      delay;
    logic [SlvDelayIndexWidth-1:0] delay_index;
    fp_t                           mse;
    logic [SlvDelaysMax-1:0]       failed;
    fp_t                           residual;
    logic [SlvTapScaleWidth-1:0]   tap_scale;
  } gmb_slv_result_t;

  function automatic fp_class_t fp_classify(input logic [FpWidth-2:0] magnitude);
    logic [FpExpWidth-1:0] exponent;
    logic [FpFracWidth-1:0] fraction;
    fp_class_t kind;
    exponent = magnitude[FpWidth-2-:FpExpWidth];
    fraction = magnitude[FpFracWidth-1:0];
    kind.is_zero = (exponent == '0);
    kind.is_inf = (exponent == FpExpMax) && (fraction == '0);
    kind.is_nan = (exponent == FpExpMax) && (fraction != '0);
    return kind;
  endfunction

  // Engine sizes
  localparam int unsigned SlvLanes = 4;
  localparam int unsigned SlvSlots = 4;
  localparam int unsigned SlvCrossLagsMax = 190;
  localparam int unsigned SlvIndexWidth = 8;
  localparam int unsigned SlvElemWidth = 7;
  localparam int unsigned SlvWordWidth = 5;
  localparam int unsigned SlvCorAddrWidth = 9;
  localparam int unsigned SlvCorRyyBase = 0;
  localparam int unsigned SlvCorRxxBase = 32;
  localparam int unsigned SlvCorCrossBase = 160;
  localparam int unsigned SlvAttempts = 4;
  localparam int unsigned SlvShiftStepExp = 4;
  localparam int unsigned SlvTapTopExp = 16;

  // Matrix memory of four one-float banks with R and H, Z by column, and G
  localparam int unsigned SlvMatAddrWidth = 12;
  localparam int unsigned SlvMatDepth = 3280;
  localparam int unsigned SlvZStride = 8;
  localparam logic [SlvMatAddrWidth-1:0] SlvRBase = 12'd0;
  localparam logic [SlvMatAddrWidth-1:0] SlvZBase = 12'd2112;
  localparam logic [SlvMatAddrWidth-1:0] SlvGBase = 12'd3136;

  localparam fp_t FpPosZero = 32'h0000_0000;
  localparam fp_t FpNegZero = 32'h8000_0000;
  localparam fp_t FpOne = 32'h3F80_0000;
  localparam fp_t FpTwo = 32'h4000_0000;

  typedef logic [SlvIndexWidth-1:0] slv_index_t;
  typedef logic [SlvMatAddrWidth-1:0] slv_addr_t;
  typedef fp_t [SlvLanes-1:0] fp_word_t;

  // Engine passes
  typedef enum logic [3:0] {
    PASS_LOAD_G,
    PASS_LOAD_Z,
    PASS_CHOL_DIAG,
    PASS_CHOL_OFF,
    PASS_Z,
    PASS_RDELTA,
    PASS_SUM,
    PASS_FWD,
    PASS_BACK,
    PASS_NORM,
    PASS_SCALE_B,
    PASS_AUTO,
    PASS_XQ,
    PASS_U,
    PASS_TAU_B,
    PASS_RESID
  } slv_pass_e;

  typedef struct packed {
    slv_pass_e                     kind;
    logic                          matrix_g;
    logic                          use_best;
    slv_index_t                    row;
    slv_index_t                    size;
    logic [SlvDelayIndexWidth-1:0] delay;
    fp_t                           broadcast;
  } slv_pass_t;

  // One word issued to the lanes
  typedef struct packed {
    logic                    valid;
    logic [1:0]              slot;
    logic                    first;
    logic                    last;
    logic [SlvElemWidth-1:0] word;
    slv_index_t              offset;
    logic [SlvLanes-1:0]     mask;
    slv_addr_t               ram_addr;
    logic [1:0]              base_lane;
    slv_index_t              base_index;
    logic [SlvElemWidth-1:0] scale_index;
    logic                    scale_two;
    logic [SlvElemWidth-1:0] dest_elem;
    slv_addr_t               dest_addr;
    logic [1:0]              dest_bank;
    logic                    dest_diag;
  } slv_issue_t;

  // What travels with a word through the lanes
  typedef struct packed {
    logic [1:0]              slot;
    logic                    first;
    logic                    last;
    logic [SlvElemWidth-1:0] word;
    logic [SlvLanes-1:0]     mask;
    logic [SlvElemWidth-1:0] dest_elem;
    slv_addr_t               dest_addr;
    logic [1:0]              dest_bank;
    logic                    dest_diag;
    fp_t                     base;
    fp_t                     scale;
  } slv_tag_t;

  typedef enum logic [1:0] {
    SCALAR_ADD,
    SCALAR_MUL,
    SCALAR_DIV,
    SCALAR_SQRT
  } slv_scalar_e;

  typedef enum logic [1:0] {
    COR_RYY,
    COR_RXX,
    COR_CROSS
  } slv_cor_target_e;

  // Sequencer steps
  localparam int unsigned SlvSeqStateWidth = 6;

  typedef enum logic [SlvSeqStateWidth-1:0] {
    SEQ_IDLE,
    SEQ_CONVERT,
    SEQ_CHOL_DIAG,
    SEQ_CHOL_D,
    SEQ_CHOL_P,
    SEQ_CHOL_TEST,
    SEQ_CHOL_DECIDE,
    SEQ_CHOL_RCP,
    SEQ_CHOL_WRITE,
    SEQ_CHOL_OFF,
    SEQ_CHOL_NEXT,
    SEQ_DELAY_START,
    SEQ_Z_LOAD,
    SEQ_Z_ROW,
    SEQ_Z_NEXT,
    SEQ_RD_LOAD,
    SEQ_RD_ROW,
    SEQ_RD_NEXT,
    SEQ_MD_SUM,
    SEQ_MD_DIV,
    SEQ_MD_TEST,
    SEQ_SHIFT,
    SEQ_ITER_START,
    SEQ_FWD,
    SEQ_FWD_NEXT,
    SEQ_BACK_V,
    SEQ_BACK_WRITE,
    SEQ_BACK_NEXT,
    SEQ_NORM,
    SEQ_NORM_SQRT,
    SEQ_NORM_RCP,
    SEQ_SCALE_B,
    SEQ_ITER_NEXT,
    SEQ_AUTO,
    SEQ_XQ,
    SEQ_U,
    SEQ_ZQ,
    SEQ_MU,
    SEQ_TAU,
    SEQ_TAU_B,
    SEQ_RESID,
    SEQ_RHO_DOT,
    SEQ_RHO_SQRT,
    SEQ_RHO_DIV,
    SEQ_BEST,
    SEQ_DELAY_FAIL,
    SEQ_DELAY_NEXT,
    SEQ_FINAL,
    SEQ_FINAL_U,
    SEQ_TAPS,
    SEQ_DONE,
    SEQ_ABORT,
    SEQ_WAIT_PASS,
    SEQ_WAIT_SCALAR
  } slv_seq_state_e;

  // Factorization in progress
  typedef enum logic [1:0] {
    CHOL_RYY_PLAIN,
    CHOL_RYY_LOADED,
    CHOL_RDELTA
  } slv_chol_e;

  // Pass classes
  function automatic logic pass_is_ring(input slv_pass_e kind);
    return (kind == PASS_CHOL_DIAG) || (kind == PASS_CHOL_OFF) || (kind == PASS_Z)
        || (kind == PASS_RDELTA) || (kind == PASS_SUM) || (kind == PASS_FWD)
        || (kind == PASS_NORM) || (kind == PASS_AUTO) || (kind == PASS_XQ) || (kind == PASS_U);
  endfunction

  function automatic logic pass_is_dot(input slv_pass_e kind);
    return pass_is_ring(kind) && (kind != PASS_U);
  endfunction

  function automatic logic pass_subtracts_base(input slv_pass_e kind);
    return (kind == PASS_CHOL_OFF) || (kind == PASS_Z) || (kind == PASS_RDELTA)
        || (kind == PASS_FWD);
  endfunction

  function automatic logic pass_reads_ram(input slv_pass_e kind);
    return (kind == PASS_LOAD_G) || (kind == PASS_LOAD_Z) || (kind == PASS_CHOL_DIAG)
        || (kind == PASS_CHOL_OFF) || (kind == PASS_Z) || (kind == PASS_RDELTA)
        || (kind == PASS_FWD) || (kind == PASS_BACK) || (kind == PASS_U);
  endfunction

  function automatic logic pass_is_load(input slv_pass_e kind);
    return (kind == PASS_LOAD_G) || (kind == PASS_LOAD_Z);
  endfunction

  function automatic logic pass_is_product(input slv_pass_e kind);
    return (kind == PASS_SCALE_B) || (kind == PASS_TAU_B);
  endfunction

  function automatic logic pass_is_update(input slv_pass_e kind);
    return (kind == PASS_BACK) || (kind == PASS_RESID);
  endfunction

  // Packed triangle, row i starts at (a + 1)(2a + b) words for i = 4a + b
  function automatic slv_addr_t row_start(input logic [SlvElemWidth-1:0] row);
    logic [  SlvWordWidth:0] quad;
    logic [SlvWordWidth+1:0] span;
    quad = {1'b0, row[SlvElemWidth-1:2]} + 1'b1;
    span = {row[SlvElemWidth-1:2], 1'b0} + (SlvWordWidth + 2)'(row[1:0]);
    return SlvMatAddrWidth'(quad) * SlvMatAddrWidth'(span);
  endfunction

  localparam fp_class_t FpClassNormal = '{is_zero: 1'b0, is_inf: 1'b0, is_nan: 1'b0};
  localparam fp_class_t FpClassZero = '{is_zero: 1'b1, is_inf: 1'b0, is_nan: 1'b0};
  localparam fp_class_t FpClassNan = '{is_zero: 1'b0, is_inf: 1'b0, is_nan: 1'b1};

  function automatic logic fp_is_finite(input logic [FpWidth-2:0] magnitude);
    fp_class_t kind;
    kind = fp_classify(magnitude);
    return (kind == FpClassNormal) || (kind == FpClassZero);
  endfunction

  function automatic logic fp_is_zero(input logic [FpWidth-2:0] magnitude);
    fp_class_t kind;
    kind = fp_classify(magnitude);
    return kind == FpClassZero;
  endfunction

  function automatic logic fp_is_nan(input logic [FpWidth-2:0] magnitude);
    fp_class_t kind;
    kind = fp_classify(magnitude);
    return kind == FpClassNan;
  endfunction

  // a < b by sign and magnitude, with subnormals and both zeros equal, and
  // false when either is NaN
  function automatic logic fp_less(input fp_t a, input fp_t b);
    logic a_zero;
    logic b_zero;
    logic a_negative;
    logic b_negative;
    a_zero = fp_is_zero(a[FpWidth-2:0]);
    b_zero = fp_is_zero(b[FpWidth-2:0]);
    a_negative = a[FpWidth-1] && !a_zero;
    b_negative = b[FpWidth-1] && !b_zero;
    if (fp_is_nan(a[FpWidth-2:0]) || fp_is_nan(b[FpWidth-2:0])) begin
      return 1'b0;
    end
    if (a_negative != b_negative) begin
      return a_negative;
    end
    if (a_negative) begin
      return a[FpWidth-2:0] > b[FpWidth-2:0];
    end
    return !b_zero && (a_zero || (a[FpWidth-2:0] < b[FpWidth-2:0]));
  endfunction

  function automatic logic fp_positive(input fp_t value);
    return !value[FpWidth-1] && !fp_is_zero(value[FpWidth-2:0]) && !fp_is_nan(value[FpWidth-2:0]);
  endfunction

  // value x 2^shift, flushed below 2^-126 and saturated to infinity
  function automatic fp_t fp_scale(input fp_t value, input logic signed [FpExpCalcWidth-1:0] shift);
    logic signed [FpExpCalcWidth-1:0] exponent;
    if (fp_is_zero(value[FpWidth-2:0])) begin
      return {value[FpWidth-1], (FpWidth - 1)'(0)};
    end
    if (!fp_is_finite(value[FpWidth-2:0])) begin
      return value;
    end
    exponent = FpExpCalcWidth'(value[FpWidth-2-:FpExpWidth]) + shift;
    if (exponent <= 0) begin
      return {value[FpWidth-1], (FpWidth - 1)'(0)};
    end
    if (exponent >= FpExpCalcWidth'(FpExpMax)) begin
      return {value[FpWidth-1], FpExpMax, FpFracWidth'(0)};
    end
    return {value[FpWidth-1], exponent[FpExpWidth-1:0], value[FpFracWidth-1:0]};
  endfunction

  // A count of 1 .. 255 as an exact binary32
  function automatic fp_t fp_from_count(input slv_index_t count);
    logic [ FpExpWidth-1:0] exponent;
    logic [FpFracWidth-1:0] fraction;
    exponent = '0;
    fraction = '0;
    for (int bit_index = 0; bit_index < SlvIndexWidth; bit_index++) begin
      if (count[bit_index]) begin
        exponent = FpExpWidth'(FpBias + bit_index);
        fraction = FpFracWidth'({15'd0, count} << (FpFracWidth - bit_index));
      end
    end
    return {1'b0, exponent, fraction};
  endfunction

  // Round and pack, shared by the arithmetic units
  localparam int unsigned FpNormWidth = SlvCorDataWidth;
  localparam int unsigned FpNormCountWidth = $clog2(FpNormWidth + 1);

  typedef logic signed [FpExpCalcWidth-1:0] fp_exp_t;

  typedef struct packed {
    fp_exp_t                exponent;
    logic [FpFracWidth-1:0] fraction;
  } fp_rounded_t;

  // Leading zeros of a value placed at the top of FpNormWidth bits
  function automatic logic [FpNormCountWidth-1:0] fp_leading_zeros(
      input logic [FpNormWidth-1:0] value);
    logic [FpNormCountWidth-1:0] count;
    count = FpNormCountWidth'(FpNormWidth);
    for (int bit_index = 0; bit_index < FpNormWidth; bit_index++) begin
      if (value[bit_index]) begin
        count = FpNormCountWidth'(FpNormWidth - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // Round a normalized significand to nearest even. Just below 2^-126 only an
  // all-ones significand rounds up to the smallest normal on the subnormal
  // grid. Carrying it here makes the result equal to gradual underflow
  // followed by a flush. A sum or a converted word never lands there, because
  // it is exact at that size.
  function automatic fp_rounded_t fp_round(input fp_exp_t exponent,
                                           input logic [FpMantWidth-1:0] mant, input logic guard,
                                           input logic sticky);
    logic        [FpMantWidth:0] rounded;
    logic                        tiny_carry;
    fp_rounded_t                 result;
    tiny_carry = (exponent == fp_exp_t'(0)) && (&mant);
    rounded = {1'b0, mant} + (FpMantWidth + 1)'((guard && (sticky || mant[0])) || tiny_carry);
    result.exponent = rounded[FpMantWidth] ? exponent + fp_exp_t'(1) : exponent;
    result.fraction = rounded[FpMantWidth] ? '0 : rounded[FpFracWidth-1:0];
    return result;
  endfunction

  // Flush below 2^-126 and overflow to infinity
  function automatic fp_t fp_pack(input logic sign, input fp_rounded_t rounded);
    if (rounded.exponent <= fp_exp_t'(0)) begin
      return {sign, (FpWidth - 1)'(0)};
    end
    if (rounded.exponent >= fp_exp_t'(FpExpMax)) begin
      return {sign, FpExpMax, FpFracWidth'(0)};
    end
    return {sign, rounded.exponent[FpExpWidth-1:0], rounded.fraction};
  endfunction

endpackage
