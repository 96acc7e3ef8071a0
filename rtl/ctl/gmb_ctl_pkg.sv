// Control unit register map and internal types

package gmb_ctl_pkg;

  import gmb_pkg::*;

  localparam int unsigned StrbWidth = ApbDataWidth / 8;
  localparam int unsigned RegOffsetWidth = 8;
  localparam int unsigned LineOffsetWidth = 18;
  localparam int unsigned CounterWidth = 32;

  // Regions
  localparam logic [ApbAddrWidth-1:0] GlobalBase = 21'h10_0000;
  localparam int unsigned LineSelectLow = LineOffsetWidth;

  // Line register offsets
  localparam logic [RegOffsetWidth-1:0] RegCtrl = 8'h00;
  localparam logic [RegOffsetWidth-1:0] RegCmd = 8'h04;
  localparam logic [RegOffsetWidth-1:0] RegFrame = 8'h08;
  localparam logic [RegOffsetWidth-1:0] RegOffset = 8'h0C;
  localparam logic [RegOffsetWidth-1:0] RegTeq = 8'h10;
  localparam logic [RegOffsetWidth-1:0] RegSlope = 8'h14;
  localparam logic [RegOffsetWidth-1:0] RegVcxo = 8'h18;
  localparam logic [RegOffsetWidth-1:0] RegLoadSwap = 8'h1C;
  localparam logic [RegOffsetWidth-1:0] RegStatus = 8'h20;
  localparam logic [RegOffsetWidth-1:0] RegSeq = 8'h24;
  localparam logic [RegOffsetWidth-1:0] RegLineIrqStatus = 8'h30;
  localparam logic [RegOffsetWidth-1:0] RegLineIrqEnable = 8'h34;
  localparam logic [RegOffsetWidth-1:0] RegDropCount = 8'h40;
  localparam logic [RegOffsetWidth-1:0] RegSentCount = 8'h44;
  localparam logic [RegOffsetWidth-1:0] RegStuffRefusedCount = 8'h48;
  localparam logic [RegOffsetWidth-1:0] RegCorCfg0 = 8'h50;
  localparam logic [RegOffsetWidth-1:0] RegCorCfg1 = 8'h54;
  localparam logic [RegOffsetWidth-1:0] RegCorCmd = 8'h58;
  localparam logic [RegOffsetWidth-1:0] RegCorStatus = 8'h5C;
  localparam logic [RegOffsetWidth-1:0] RegFeqAdapt = 8'h60;
  localparam logic [RegOffsetWidth-1:0] RegFeqEpower = 8'h64;
  localparam logic [RegOffsetWidth-1:0] RegFeqTrain = 8'h68;
  localparam logic [RegOffsetWidth-1:0] RegFeqScale = 8'h6C;
  localparam logic [RegOffsetWidth-1:0] RegFeqTrainStatus = 8'h70;
  localparam logic [RegOffsetWidth-1:0] RegSlvCfg0 = 8'h80;
  localparam logic [RegOffsetWidth-1:0] RegSlvCfg1 = 8'h84;
  localparam logic [RegOffsetWidth-1:0] RegSlvExp0 = 8'h88;
  localparam logic [RegOffsetWidth-1:0] RegSlvExp1 = 8'h8C;
  localparam logic [RegOffsetWidth-1:0] RegSlvCmd = 8'h90;
  localparam logic [RegOffsetWidth-1:0] RegSlvStatus = 8'h94;
  localparam logic [RegOffsetWidth-1:0] RegSlvDelay = 8'h98;
  localparam logic [RegOffsetWidth-1:0] RegSlvMse = 8'h9C;
  localparam logic [RegOffsetWidth-1:0] RegSlvFailed = 8'hA0;
  localparam logic [RegOffsetWidth-1:0] RegSlvResidual = 8'hA4;
  localparam logic [RegOffsetWidth-1:0] RegSlvScale = 8'hA8;
  localparam logic [RegOffsetWidth-1:0] RegTseqCfg = 8'hB0;
  localparam logic [RegOffsetWidth-1:0] RegTseqCmd = 8'hB4;
  localparam logic [RegOffsetWidth-1:0] RegTseqStatus = 8'hB8;
  localparam logic [RegOffsetWidth-1:0] RegTseqData = 8'hBC;
  localparam logic [RegOffsetWidth-1:0] RegTseqIrqStatus = 8'hC0;
  localparam logic [RegOffsetWidth-1:0] RegTseqIrqEnable = 8'hC4;

  // Global register offsets
  localparam logic [RegOffsetWidth-1:0] RegId = 8'h00;
  localparam logic [RegOffsetWidth-1:0] RegBuild = 8'h04;
  localparam logic [RegOffsetWidth-1:0] RegScratch = 8'h08;
  localparam logic [RegOffsetWidth-1:0] RegGlobalIrqStatus = 8'h10;
  localparam logic [RegOffsetWidth-1:0] RegGlobalIrqEnable = 8'h14;
  localparam logic [RegOffsetWidth-1:0] RegIrqLines = 8'h18;
  localparam logic [RegOffsetWidth-1:0] RegDescSkippedCount = 8'h20;
  localparam logic [RegOffsetWidth-1:0] RegSymUnmatchedCount = 8'h24;
  localparam logic [RegOffsetWidth-1:0] RegSymShortCount = 8'h28;
  localparam logic [RegOffsetWidth-1:0] RegSymLongCount = 8'h2C;
  localparam logic [RegOffsetWidth-1:0] RegRecMissingCount = 8'h30;
  localparam logic [RegOffsetWidth-1:0] RegAfeOverrunCount = 8'h34;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h474D_4251;

  // Field positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAdaptBit = 1;
  localparam int unsigned CtrlTrackBit = 2;
  localparam int unsigned CtrlWidth = 3;

  localparam int unsigned CmdSoftResetBit = 0;
  localparam int unsigned CmdSlipBit = 1;
  localparam int unsigned CmdStuffBit = 2;
  localparam int unsigned CmdBankSwitchBit = 3;
  localparam int unsigned CmdRefSendBit = 4;
  localparam int unsigned CmdTrainStartBit = 5;
  localparam int unsigned CmdEpowerStartBit = 6;

  localparam int unsigned FrameLog2nLow = 0;
  localparam int unsigned FrameCeLow = 16;

  localparam int unsigned StatusActiveBankBit = 0;
  localparam int unsigned StatusBankPendingBit = 1;
  localparam int unsigned StatusSlipPendingBit = 2;
  localparam int unsigned StatusStuffPendingBit = 3;
  localparam int unsigned StatusOffsetPendingBit = 4;
  localparam int unsigned StatusFramePendingBit = 5;
  localparam int unsigned StatusRefPendingBit = 6;
  localparam int unsigned StatusLoadArmedBit = 7;
  localparam int unsigned StatusActiveLoadBankBit = 8;
  localparam int unsigned StatusTrainBusyBit = 9;
  localparam int unsigned StatusTrainAveragedBit = 10;
  localparam int unsigned StatusEpowerBusyBit = 11;
  localparam int unsigned StatusCoefBusyBit = 12;
  localparam int unsigned StatusGenLow = 16;
  localparam int unsigned StatusEpochLow = 20;

  localparam int unsigned SeqRefCountLow = 16;

  localparam int unsigned FeqTrainEpochLow = 8;
  localparam int unsigned FeqScaleExpLow = 16;
  localparam int unsigned FeqTrainSymbolsLow = 16;

  localparam int unsigned CorCfgTapsLow = 0;
  localparam int unsigned CorCfgWindowLow = 8;
  localparam int unsigned CorCfgDelaysLow = 16;
  localparam int unsigned CorCfgDelay0Low = 0;
  localparam int unsigned CorCfgPeriodsLow = 16;
  localparam int unsigned CorCfgShiftLow = 24;
  localparam int unsigned CorCmdStartBit = 0;
  localparam int unsigned CorStatusBusyBit = 0;
  localparam int unsigned CorStatusDoneBit = 1;
  localparam int unsigned CorStatusSaturatedBit = 2;

  // Solver job and result fields
  localparam int unsigned SlvCfgTapsLow = 0;
  localparam int unsigned SlvCfgWindowLow = 8;
  localparam int unsigned SlvCfgDelaysLow = 16;
  localparam int unsigned SlvCfgDelay0Low = 0;
  localparam int unsigned SlvCfgIterationsLow = 16;
  localparam int unsigned SlvExpCorLow = 0;
  localparam int unsigned SlvExpRxxLow = 8;
  localparam int unsigned SlvExpLoadLow = 0;
  localparam int unsigned SlvExpShiftLow = 8;
  localparam int unsigned SlvExpPivotLow = 16;
  localparam int unsigned SlvCmdStartBit = 0;
  localparam int unsigned SlvStatusBusyBit = 0;
  localparam int unsigned SlvStatusDoneBit = 1;
  localparam int unsigned SlvStatusResultLow = 2;
  localparam int unsigned SlvStatusRefusedBit = 4;
  localparam int unsigned SlvDelayIndexLow = 16;

  // Reset values of the job fields, the typical job of the solver document
  localparam int unsigned SlvIterationsReset = 24;
  localparam int unsigned SlvLoadExpReset = 12;
  localparam int unsigned SlvShiftExpReset = 16;
  localparam int unsigned SlvPivotExpReset = 20;

  // Training sequencer fields
  localparam int unsigned TseqCmdStartBit = 0;
  localparam int unsigned TseqCmdFirstLow = 4;
  localparam int unsigned TseqCmdLastLow = 8;
  localparam int unsigned TseqStatusBusyBit = 0;
  localparam int unsigned TseqStatusDoneBit = 1;
  localparam int unsigned TseqStatusFailedBit = 2;
  localparam int unsigned TseqStatusStepLow = 4;
  localparam int unsigned TseqStatusRestartsLow = 8;
  localparam int unsigned TseqRestartsWidth = 8;
  localparam int unsigned TseqDataSwapBit = 28;
  localparam int unsigned TseqDataAdaptBit = 29;
  localparam int unsigned TseqSteps = 7;
  localparam int unsigned TseqRefLimitPeriods = 16;

  // Periods after a soft reset or frame change in which lock events are
  // checked against the floor
  localparam int unsigned LockGuardPeriods = 16;
  localparam int unsigned TseqIrqFailedLow = 8;
  localparam int unsigned TseqIrqWidth = TseqIrqFailedLow + TseqSteps;
  localparam logic [TseqIrqWidth-1:0] TseqIrqUsed = 15'h7F7F;

  typedef enum logic [2:0] {
    TSEQ_IDLE      = 3'd0,
    TSEQ_LOCK      = 3'd1,
    TSEQ_CORRELATE = 3'd2,
    TSEQ_SOLVE     = 3'd3,
    TSEQ_SWITCH    = 3'd4,
    TSEQ_AVERAGE   = 3'd5,
    TSEQ_REFERENCE = 3'd6,
    TSEQ_DATA      = 3'd7
  } ctl_tseq_step_e;

  // Data mode that the DATA step switches to
  typedef struct packed {
    logic [Log2nWidth-1:0] log2n;
    logic [CeWidth-1:0]    ce;
    logic                  swap;
    logic                  adapt;
  } ctl_tseq_data_t;

  // Commands of the training sequencer to its line. The pulses leave a
  // register each, except load_arm and adapt_set, which act on the edge of the
  // event that causes them.
  typedef struct packed {
    logic                   cor_start;
    logic                   job_start;
    logic                   bank_switch;
    logic [OffsetWidth-1:0] offset;
    logic                   train_start;
    logic [EpochWidth-1:0]  train_epoch;
    logic                   ref_send;
    logic                   frame_load;
    logic [Log2nWidth-1:0]  frame_log2n;
    logic [CeWidth-1:0]     frame_ce;
    logic                   load_arm;
    logic [SeqWidth-1:0]    load_seq;
    logic                   adapt_set;
  } ctl_tseq_cmd_t;

  localparam int unsigned BuildLinesLow = 0;
  localparam int unsigned BuildLinesWidth = 3;
  localparam int unsigned BuildLog2nLow = 8;
  localparam int unsigned BuildSamplesLow = 16;
  localparam int unsigned BuildSamplesWidth = 2;

  // Interrupt bits
  localparam int unsigned LineIrqSymDrop = 0;
  localparam int unsigned LineIrqStuffRefused = 1;
  localparam int unsigned LineIrqBankSwitched = 2;
  localparam int unsigned LineIrqLoadSwapped = 3;
  localparam int unsigned LineIrqFrameApplied = 4;
  localparam int unsigned LineIrqOffsetApplied = 5;
  localparam int unsigned LineIrqRefSent = 6;
  localparam int unsigned LineIrqTrainDone = 7;
  localparam int unsigned LineIrqEpowerDone = 8;
  localparam int unsigned LineIrqCorDone = 9;
  localparam int unsigned LineIrqLock = 10;
  localparam int unsigned LineIrqLockLost = 11;
  localparam int unsigned LineIrqSlvDone = 12;
  localparam int unsigned LineIrqSlvFailed = 13;
  localparam int unsigned LineIrqTseqDone = 14;
  localparam int unsigned LineIrqTseqFailed = 15;
  localparam int unsigned LineIrqWidth = 16;
  localparam logic [LineIrqWidth-1:0] LineIrqUsed = 16'hFFFF;

  localparam int unsigned GlobalIrqAfeOverrun = 0;
  localparam int unsigned GlobalIrqDescSkipped = 1;
  localparam int unsigned GlobalIrqSymUnmatched = 2;
  localparam int unsigned GlobalIrqSymShort = 3;
  localparam int unsigned GlobalIrqSymLong = 4;
  localparam int unsigned GlobalIrqRecMissing = 5;
  localparam int unsigned GlobalIrqWidth = 6;

  // Table windows inside a line region
  localparam int unsigned TeqBankSelectBit = 7;
  localparam int unsigned LoadBankSelectBit = 13;

  // Correlation entries: word 1 holds bits [47:32], sign-extended
  localparam int unsigned CorWord1Width = 16;

  // FEQ coefficient words
  localparam int unsigned FcoefImagExtWidth = 24;
  localparam int unsigned FcoefExpLow = 24;
  localparam int unsigned FcoefWord1Low = ApbDataWidth;

  typedef enum logic [2:0] {
    TBL_TEQ,
    TBL_REF,
    TBL_FCOEF,
    TBL_FLOAD,
    TBL_FGAIN,
    TBL_FACC,
    TBL_COR,
    TBL_TRK
  } ctl_table_e;

  localparam int unsigned TableCount = 8;

  typedef enum logic [1:0] {
    REGION_NONE,
    REGION_LINE_REG,
    REGION_GLOBAL_REG,
    REGION_TABLE
  } ctl_region_e;

  // Register access as decoded in the setup phase
  typedef struct packed {
    logic [RegOffsetWidth-1:0] reg_offset;
    logic                      write;
    logic [ApbDataWidth-1:0]   wdata;
    logic [StrbWidth-1:0]      strb;
  } ctl_reg_access_t;

  // Table access as decoded in the setup phase
  typedef struct packed {
    logic [LineWidth-1:0]      line;
    ctl_table_e                table_sel;
    logic [TableAddrWidth-1:0] entry;
    logic                      bank;
    logic                      coef_word1;
    logic                      write;
    logic [ApbDataWidth-1:0]   wdata;
    logic [StrbWidth-1:0]      strb;
  } ctl_tbl_access_t;

  typedef struct packed {
    ctl_region_e          region;
    logic [LineWidth-1:0] line;
    ctl_reg_access_t      reg_access;
    ctl_tbl_access_t      tbl_access;
  } ctl_access_t;

  // Line state that the table router needs for its refusals
  typedef struct packed {
    logic enable;
    logic adapt;
    logic coef_busy;
    logic active_bank;
    logic bank_pending;
    logic ref_pending;
    logic active_load_bank;
    logic load_armed;
    logic cor_busy;
    logic slv_busy;
  } ctl_line_state_t;

  // Line state behind the refusals of solver and sequencer starts, for the
  // checkers and proofs
  typedef struct packed {
    logic          enable;
    logic          tseq_busy;
    logic          tseq_late;
    logic          slv_busy;
    logic          bank_pending;
    logic          offset_pending;
    logic          frame_pending;
    logic          cor_busy;
    logic          train_busy;
    logic          epower_busy;
    logic          train_averaged;
    logic          ref_pending;
    logic          load_armed;
    logic          data_swap;
    logic          data_adapt;
    logic          data_frame_same;
    ctl_tseq_cmd_t tseq_cmd;
  } ctl_line_view_t;

  // Register response of one block
  typedef struct packed {
    logic [ApbDataWidth-1:0] rdata;
    logic                    refused;
  } ctl_reg_rsp_t;

  function automatic logic [ApbDataWidth-1:0] strobe_merge(input logic [ApbDataWidth-1:0] old_value,
                                                           input logic [ApbDataWidth-1:0] new_value,
                                                           input logic [StrbWidth-1:0] strb);
    logic [ApbDataWidth-1:0] merged;
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      merged[byte_index*8+:8] = strb[byte_index] ? new_value[byte_index*8+:8] :
          old_value[byte_index*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [ApbDataWidth-1:0] strobe_mask(input logic [StrbWidth-1:0] strb);
    logic [ApbDataWidth-1:0] mask;
    for (int byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      mask[byte_index*8+:8] = {8{strb[byte_index]}};
    end
    return mask;
  endfunction

endpackage
