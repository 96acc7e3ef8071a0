// Register offsets and APB access records of the vectoring control

package gmb_vec_ctl_pkg;

  import gmb_vec_pkg::*;

  // Address map
  localparam int unsigned BlockOffsetWidth = 10;
  localparam int unsigned BlockSelectWidth = VecApbAddrWidth - BlockOffsetWidth;
  localparam logic [BlockSelectWidth-1:0] GlobalBlock = 6'd0;
  localparam logic [BlockSelectWidth-1:0] UsBlock = 6'd1;
  localparam logic [BlockSelectWidth-1:0] DsBlock = 6'd2;

  typedef logic [BlockOffsetWidth-1:0] gmb_vec_ctl_offset_t;

  typedef enum logic [2:0] {
    REGION_NONE   = 3'd0,
    REGION_GLOBAL = 3'd1,
    REGION_US     = 3'd2,
    REGION_DS     = 3'd3,
    REGION_DIAG   = 3'd4
  } gmb_vec_ctl_region_e;

  // One APB access as captured in its setup phase
  typedef struct packed {
    gmb_vec_ctl_offset_t        offset;
    logic                       write;
    logic                       strb_full;
    logic [VecApbDataWidth-1:0] wdata;
  } gmb_vec_ctl_access_t;

  typedef struct packed {
    logic                       ready;
    logic                       error;
    logic [VecApbDataWidth-1:0] rdata;
  } gmb_vec_ctl_rsp_t;

  // Counter events of one direction, in the order of IRQ_STATUS
  typedef struct packed {
    gmb_vec_mask_t sat;
    gmb_vec_mask_t size;
    gmb_vec_mask_t late;
    gmb_vec_mask_t missing;
  } gmb_vec_ctl_line_events_t;

  // Global registers
  localparam gmb_vec_ctl_offset_t RegId = 10'h000;
  localparam gmb_vec_ctl_offset_t RegIrqStatus = 10'h004;
  localparam gmb_vec_ctl_offset_t RegIrqEnable = 10'h008;
  localparam gmb_vec_ctl_offset_t RegIrqStatus2 = 10'h00C;
  localparam gmb_vec_ctl_offset_t RegIrqEnable2 = 10'h010;
  localparam gmb_vec_ctl_offset_t RegErrApplied = 10'h014;
  localparam gmb_vec_ctl_offset_t RegErrDropAge = 10'h018;
  localparam gmb_vec_ctl_offset_t RegErrDropAdapt = 10'h01C;
  localparam gmb_vec_ctl_offset_t RegErrDropIncomplete = 10'h020;
  localparam gmb_vec_ctl_offset_t RegErrDropBand = 10'h024;
  localparam gmb_vec_ctl_offset_t RegUsSyncSkip = 10'h028;
  localparam gmb_vec_ctl_offset_t RegUsSyncDone = 10'h02C;

  localparam logic [VecApbDataWidth-1:0] VecIdValue = 32'h4756_5831;
  localparam int unsigned IrqStatus2Width = 12;

  // Direction registers
  localparam gmb_vec_ctl_offset_t RegCtrl = 10'h000;
  localparam gmb_vec_ctl_offset_t RegStatus = 10'h004;
  localparam gmb_vec_ctl_offset_t RegVecMask = 10'h008;
  localparam gmb_vec_ctl_offset_t RegAdaptMask = 10'h00C;
  localparam gmb_vec_ctl_offset_t RegLog2n = 10'h010;
  localparam gmb_vec_ctl_offset_t RegBand = 10'h014;
  localparam gmb_vec_ctl_offset_t RegSetTimeout = 10'h018;
  localparam gmb_vec_ctl_offset_t RegSyncPeriod = 10'h01C;
  localparam gmb_vec_ctl_offset_t RegSyncIndex = 10'h020;
  localparam gmb_vec_ctl_offset_t RegSyncPhase = 10'h024;
  localparam gmb_vec_ctl_offset_t RegSyncCount = 10'h028;
  localparam gmb_vec_ctl_offset_t RegPilotLog2 = 10'h02C;
  localparam gmb_vec_ctl_offset_t RegSyncScale = 10'h030;
  localparam gmb_vec_ctl_offset_t RegDecim = 10'h034;
  localparam gmb_vec_ctl_offset_t RegErrAge = 10'h038;
  localparam gmb_vec_ctl_offset_t RegFlushDrop = 10'h0B0;
  localparam gmb_vec_ctl_offset_t RegCoefAddr = 10'h0C0;
  localparam gmb_vec_ctl_offset_t RegCoefData = 10'h0C4;
  localparam gmb_vec_ctl_offset_t RegPatternAddr = 10'h0C8;
  localparam gmb_vec_ctl_offset_t RegPatternData = 10'h0CC;
  localparam gmb_vec_ctl_offset_t RegDiagAddr = 10'h0D0;
  localparam gmb_vec_ctl_offset_t RegDiagDRe = 10'h0D4;
  localparam gmb_vec_ctl_offset_t RegDiagDIm = 10'h0D8;
  localparam gmb_vec_ctl_offset_t RegDiagR = 10'h0DC;
  localparam gmb_vec_ctl_offset_t RegDiagRExp = 10'h0E0;

  // Per-line groups of four words, selected by offset[9:4]
  localparam int unsigned GroupLow = 4;
  localparam int unsigned GroupWidth = BlockOffsetWidth - GroupLow;
  localparam logic [GroupWidth-1:0] GroupSetOffset = 6'h04;
  localparam logic [GroupWidth-1:0] GroupStep = 6'h05;
  localparam logic [GroupWidth-1:0] GroupMissing = 6'h06;
  localparam logic [GroupWidth-1:0] GroupLate = 6'h07;
  localparam logic [GroupWidth-1:0] GroupSize = 6'h08;
  localparam logic [GroupWidth-1:0] GroupSat = 6'h09;
  localparam logic [GroupWidth-1:0] GroupErrDrop = 6'h0A;

  // Pilot words: 0x100 + 0x20 l + 4 w
  localparam int unsigned PilotWords = VecPilotLength / VecApbDataWidth;
  localparam int unsigned PilotWordLow = 2;
  localparam int unsigned PilotWordWidth = 3;
  localparam int unsigned PilotLineLow = PilotWordLow + PilotWordWidth;
  localparam int unsigned PilotSelectLow = PilotLineLow + VecLineWidth;
  localparam logic [BlockOffsetWidth-PilotSelectLow-1:0] PilotSelect = 3'b010;

  // Field reset values
  localparam logic [VecLog2nWidth-1:0] Log2nReset = 4'd13;
  localparam logic [VecToneWidth-1:0] BandHiReset = 12'hFFF;
  localparam logic [VecStepWidth-1:0] StepReset = 4'd4;
  localparam logic [VecStepWidth-1:0] DstepReset = 4'd4;
  localparam logic [VecErrAgeWidth-1:0] ErrAgeReset = 4'd4;
  localparam logic [VecPilotLog2Width-1:0] PilotLog2Max = 4'd8;

  // Unit diagonal as COEF_DATA reads it
  localparam logic [VecApbDataWidth-1:0] CoefDiagonal = 32'h0000_4000;

endpackage
