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

endpackage
