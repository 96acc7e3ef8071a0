// Gambrel-VX shared types and sizes

package gmb_vec_pkg;

  // Lines, tones and symbols
  localparam int unsigned VecLines = 4;
  localparam int unsigned VecLineWidth = 2;
  localparam int unsigned VecLog2nWidth = 4;
  localparam int unsigned VecLog2nMin = 9;
  localparam int unsigned VecLog2nMax = 13;
  localparam int unsigned VecTonesMax = 4096;
  localparam int unsigned VecToneWidth = 12;
  localparam int unsigned VecToneCountWidth = 13;
  localparam int unsigned VecSeqWidth = 16;

  // Per-line buffer areas, two symbols at the largest N
  localparam int unsigned VecAreaTones = 8192;
  localparam int unsigned VecAreaAddrWidth = 13;

  // Stream ports
  localparam int unsigned VecUsPartWidth = 32;
  localparam int unsigned VecDsPartWidth = 16;
  localparam int unsigned VecUsUserWidth = 21;
  localparam int unsigned VecDsUserWidth = 16;
  localparam int unsigned VecUsRefBit = 20;
  localparam int unsigned VecErrPartWidth = 16;
  localparam int unsigned VecErrUserWidth = 28;
  localparam int unsigned VecErrToneLow = 0;
  localparam int unsigned VecErrCountLow = 12;

  // APB
  localparam int unsigned VecApbAddrWidth = 16;
  localparam int unsigned VecApbDataWidth = 32;

  // Coefficients, Q2.14 with a unit diagonal that is not stored
  localparam int unsigned VecCoefWidth = 16;
  localparam int unsigned VecCoefFracBits = 14;
  localparam int unsigned VecTerms = VecLines - 1;
  localparam int unsigned VecTermWidth = 2 * VecCoefWidth;
  localparam int unsigned VecRowWidth = VecTerms * VecTermWidth;
  localparam int unsigned VecRows = VecTonesMax * VecLines;
  localparam int unsigned VecRowAddrWidth = VecToneWidth + VecLineWidth;
  localparam int unsigned VecTermIndexWidth = 2;
  localparam int unsigned VecDeltaWidth = 18;

  // Upstream direct-path estimates and their reciprocals
  localparam int unsigned VecDiagPartWidth = 32;
  localparam int unsigned VecDiagDeltaWidth = 34;
  localparam int unsigned VecRecipPartWidth = 16;
  localparam int unsigned VecRecipExpWidth = 6;
  localparam int unsigned VecRecipFracBase = 28;

  // Sync errors
  localparam int unsigned VecSyncErrWidth = 2 * VecUsPartWidth;

  // Registers
  localparam int unsigned VecStepWidth = 4;
  localparam int unsigned VecDecimWidth = 3;
  localparam int unsigned VecErrAgeWidth = 4;
  localparam int unsigned VecTimeoutWidth = 24;
  localparam int unsigned VecPeriodWidth = 9;
  localparam int unsigned VecPeriodReset = 257;
  localparam int unsigned VecPilotLog2Width = 4;
  localparam int unsigned VecPilotLength = 256;
  localparam int unsigned VecPilotIndexWidth = 8;
  localparam int unsigned VecScaleWidth = 4;
  localparam int unsigned VecCounterWidth = 16;
  localparam int unsigned VecPatternWidth = 2 * VecLines;
  localparam int unsigned VecSyncTableDepth = 16;

  // Handed symbols that a flush drops in the matrix, at most one per output
  // FIFO entry and the symbol being read
  localparam int unsigned VecFlushDropWidth = 4;

  // Fixed latencies of the read ports that the matrix uses
  localparam int unsigned VecBufferReadLatency = 2;
  localparam int unsigned VecCoefReadLatency = 2;
  localparam int unsigned VecDiagReadLatency = 2;
  localparam int unsigned VecPatternReadLatency = 2;

  typedef logic [VecLines-1:0] gmb_vec_mask_t;

  // Direction configuration, captured by a set when its first member arrives
  typedef struct packed {
    gmb_vec_mask_t                         vec_mask;
    gmb_vec_mask_t                         adapt_mask;
    logic [VecLog2nWidth-1:0]              log2n;
    logic [VecToneWidth-1:0]               band_lo;
    logic [VecToneWidth-1:0]               band_hi;
    logic [VecLines-1:0][VecStepWidth-1:0] step;
    logic [VecLines-1:0][VecStepWidth-1:0] dstep;
    logic [VecDecimWidth-1:0]              decim;
  } gmb_vec_cfg_t;

  // Live registers of a direction that no set captures
  typedef struct packed {
    logic [VecLines-1:0][VecSeqWidth-1:0] set_offset;
    logic [VecTimeoutWidth-1:0]           set_timeout;
    logic [VecPeriodWidth-1:0]            sync_period;
    logic [VecPilotLog2Width-1:0]         pilot_log2;
    logic [VecScaleWidth-1:0]             sync_scale;
    logic [VecErrAgeWidth-1:0]            err_age;
  } gmb_vec_live_t;

  // A symbol at the head of a buffer, handed to the matrix
  typedef struct packed {
    logic [VecLineWidth-1:0]      line;
    logic [VecUsUserWidth-1:0]    user;
    logic [VecToneCountWidth-1:0] tones;
    logic                         in_set;
    logic [VecSeqWidth-1:0]       set_index;
    gmb_vec_mask_t                present;
    logic                         complete;
    logic                         set_first;
    logic                         set_last;
    gmb_vec_cfg_t                 cfg;
  } gmb_vec_sym_t;

  // Sync state of a set, from the sync tracker
  typedef struct packed {
    logic                   is_sync;
    logic [VecSeqWidth-1:0] count;
  } gmb_vec_sync_t;

  // A finished upstream sync set, from the matrix to the update unit
  typedef struct packed {
    logic                   skipped;
    logic                   complete;
    logic [VecSeqWidth-1:0] count;
    gmb_vec_cfg_t           cfg;
  } gmb_vec_sync_done_t;

  // Downstream sync table entry, one per recent sync count
  typedef struct packed {
    logic                   valid;
    logic [VecSeqWidth-1:0] count;
    logic                   complete;
    gmb_vec_cfg_t           cfg;
  } gmb_vec_sync_entry_t;

  // Row read-modify-writes of a coefficient store
  typedef enum logic [1:0] {
    COEF_OP_READ  = 2'd0,
    COEF_OP_WRITE = 2'd1,
    COEF_OP_SUB   = 2'd2,
    COEF_OP_CLEAR = 2'd3
  } gmb_vec_coef_op_e;

  typedef struct packed {
    logic signed [VecDeltaWidth-1:0] re;
    logic signed [VecDeltaWidth-1:0] im;
  } gmb_vec_delta_t;

  typedef struct packed {
    gmb_vec_coef_op_e                         op;
    logic [VecRowAddrWidth-1:0]               row;
    logic [VecTerms-1:0]                      term_en;
    logic [VecTerms-1:0][VecDeltaWidth*2-1:0] data;
  } gmb_vec_coef_req_t;

  // Row read-modify-writes of the direct-path store
  typedef enum logic [1:0] {
    DIAG_OP_READ  = 2'd0,
    DIAG_OP_WRITE = 2'd1,
    DIAG_OP_ADD   = 2'd2,
    DIAG_OP_CLEAR = 2'd3
  } gmb_vec_diag_op_e;

  typedef struct packed {
    gmb_vec_diag_op_e                    op;
    logic [VecRowAddrWidth-1:0]          row;
    logic signed [VecDiagDeltaWidth-1:0] re;
    logic signed [VecDiagDeltaWidth-1:0] im;
  } gmb_vec_diag_req_t;

  typedef struct packed {
    logic signed [VecDiagPartWidth-1:0]  d_re;
    logic signed [VecDiagPartWidth-1:0]  d_im;
    logic                                r_valid;
    logic [VecRecipExpWidth-1:0]         r_exp;
    logic signed [VecRecipPartWidth-1:0] r_re;
    logic signed [VecRecipPartWidth-1:0] r_im;
  } gmb_vec_diag_row_t;


  // Sync reference of a direction: a set index with its phase and count
  typedef struct packed {
    logic [VecSeqWidth-1:0]    index;
    logic [VecPeriodWidth-1:0] phase;
    logic [VecSeqWidth-1:0]    count;
  } gmb_vec_sync_ref_t;

  // Pattern window access
  typedef struct packed {
    logic                       write;
    logic [VecToneWidth-1:0]    tone;
    logic [VecPatternWidth-1:0] data;
  } gmb_vec_pat_req_t;

  // Pilot sequences of one direction, bit n of line l is entry n
  typedef logic [VecLines-1:0][VecPilotLength-1:0] gmb_vec_pilot_t;

  // Clear command of a coefficient store
  typedef struct packed {
    logic          all;
    gmb_vec_mask_t lines;
  } gmb_vec_clear_t;

  // Buffer events of one direction, one bit per line
  typedef struct packed {
    gmb_vec_mask_t missing;
    gmb_vec_mask_t late;
    gmb_vec_mask_t size;
    logic          flush_drop;
  } gmb_vec_buf_events_t;

  // Report outcomes of the update unit, per line
  typedef struct packed {
    gmb_vec_mask_t applied;
    gmb_vec_mask_t drop_age;
    gmb_vec_mask_t drop_adapt;
    gmb_vec_mask_t drop_incomplete;
    gmb_vec_mask_t drop_band;
    logic          sync_skip;
    logic          sync_done;
  } gmb_vec_upd_events_t;

  // Term t of row i holds the coefficient of line j = t for t < i, else t + 1
  function automatic logic [VecLineWidth-1:0] term_line(input logic [VecLineWidth-1:0] row_line,
                                                        input logic [VecTermIndexWidth-1:0] term);
    return (term < row_line) ? VecLineWidth'(term) : VecLineWidth'(term + 1'b1);
  endfunction

  function automatic logic [VecTermIndexWidth-1:0] line_term(
      input logic [VecLineWidth-1:0] row_line, input logic [VecLineWidth-1:0] column);
    return (column < row_line) ? VecTermIndexWidth'(column) : VecTermIndexWidth'(column - 1'b1);
  endfunction

endpackage
