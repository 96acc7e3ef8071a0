// APB4 slave and address decode
//
// We decode the address and capture the write data in the setup phase, so the
// access phase works from flops only and every response output comes from
// flops through logic. Register accesses complete in the first access cycle.
// Table accesses wait for the router, and unmapped addresses complete at once
// with PSLVERR.

module gmb_ctl_apb
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [   StrbWidth-1:0] pstrb,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output ctl_reg_access_t                 apb_reg_access,
    output logic            [NUM_LINES-1:0] apb_line_reg_valid,
    output logic                            apb_global_reg_valid,
    input  ctl_reg_rsp_t                    reg_apb_rsp,
    output ctl_tbl_access_t                 apb_tbl_access,
    output logic                            apb_tbl_valid,
    input  logic                            tbl_apb_ready,
    input  ctl_reg_rsp_t                    tbl_apb_rsp
);

  localparam int unsigned LoadWordShift = LOG2N_MAX - 4;
  localparam int unsigned RefWordShift = LOG2N_MAX - 1;
  localparam int unsigned FcoefWordShift = LOG2N_MAX;
  localparam int unsigned FaccWordShift = LOG2N_MAX + 1;

  // Window bases, as line region offsets
  localparam logic [LineOffsetWidth-1:0] TeqWindow = 18'h0_0400;
  localparam logic [LineOffsetWidth-1:0] GainWindow = 18'h0_0500;
  localparam logic [LineOffsetWidth-1:0] TrkWindow = 18'h0_0600;
  localparam logic [LineOffsetWidth-1:0] CorWindow = 18'h0_1000;
  localparam logic [LineOffsetWidth-1:0] LoadWindow = 18'h0_4000;
  localparam logic [LineOffsetWidth-1:0] RefWindow = 18'h0_8000;
  localparam logic [LineOffsetWidth-1:0] FcoefWindow = 18'h1_0000;
  localparam logic [LineOffsetWidth-1:0] FaccWindow = 18'h2_0000;

  localparam int unsigned TeqWindowBits = 8;
  localparam int unsigned GainWindowBits = 6;
  localparam int unsigned TrkWindowBits = 8;
  localparam int unsigned CorWindowBits = 12;
  localparam int unsigned LoadWindowBits = 14;
  localparam int unsigned RefWindowBits = 15;
  localparam int unsigned FcoefWindowBits = 16;
  localparam int unsigned FaccWindowBits = 17;

  ctl_access_t                       decode_access;
  ctl_access_t                       access_q;
  logic                              access_valid_q;
  logic                              access_capture;
  logic                              access_done;
  logic                              access_active;

  logic        [LineOffsetWidth-1:0] line_offset;
  logic        [ RegOffsetWidth-1:0] reg_offset;
  logic        [ TableAddrWidth-1:0] word_index;
  logic        [ TableAddrWidth-1:0] facc_word_index;
  logic                              aligned;

  function automatic logic line_reg_mapped(input logic [RegOffsetWidth-1:0] offset);
    case (offset)
      RegCtrl, RegCmd, RegFrame, RegOffset, RegTeq, RegSlope, RegVcxo, RegLoadSwap, RegStatus,
      RegSeq, RegLineIrqStatus, RegLineIrqEnable, RegDropCount, RegSentCount,
      RegStuffRefusedCount, RegCorCfg0, RegCorCfg1, RegCorCmd, RegCorStatus, RegFeqAdapt,
      RegFeqEpower, RegFeqTrain, RegFeqScale, RegFeqTrainStatus, RegSlvCfg0, RegSlvCfg1, RegSlvExp0,
      RegSlvExp1, RegSlvCmd, RegSlvStatus, RegSlvDelay, RegSlvMse, RegSlvFailed, RegSlvResidual,
      RegSlvScale, RegTseqCfg, RegTseqCmd, RegTseqStatus, RegTseqData, RegTseqIrqStatus,
          RegTseqIrqEnable:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic global_reg_mapped(input logic [RegOffsetWidth-1:0] offset);
    case (offset)
      RegId, RegBuild, RegScratch, RegGlobalIrqStatus, RegGlobalIrqEnable, RegIrqLines,
      RegDescSkippedCount, RegSymUnmatchedCount, RegSymShortCount, RegSymLongCount,
      RegRecMissingCount, RegAfeOverrunCount:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic in_window(input logic [LineOffsetWidth-1:0] offset,
                                     input logic [LineOffsetWidth-1:0] base,
                                     input int unsigned window_bits);
    return (offset >> window_bits) == (base >> window_bits);
  endfunction

  // Decode
  assign line_offset     = paddr[LineOffsetWidth-1:0];
  assign reg_offset      = paddr[RegOffsetWidth-1:0];
  assign word_index      = TableAddrWidth'(line_offset[FcoefWindowBits-1:2]);
  assign facc_word_index = TableAddrWidth'(line_offset[FaccWindowBits-1:2]);
  assign aligned         = (paddr[1:0] == 2'b00);

  always_comb begin
    decode_access                       = '0;
    decode_access.region                = REGION_NONE;
    decode_access.line                  = paddr[LineSelectLow+:LineWidth];
    decode_access.reg_access.reg_offset = reg_offset;
    decode_access.reg_access.write      = pwrite;
    decode_access.reg_access.wdata      = pwdata;
    decode_access.reg_access.strb       = pstrb;
    decode_access.tbl_access.line       = paddr[LineSelectLow+:LineWidth];
    decode_access.tbl_access.table_sel  = TBL_TEQ;
    decode_access.tbl_access.write      = pwrite;
    decode_access.tbl_access.wdata      = pwdata;
    decode_access.tbl_access.strb       = pstrb;

    if (!aligned) begin
      decode_access.region = REGION_NONE;
    end else if (paddr >= GlobalBase) begin
      if ((paddr >> RegOffsetWidth) == (GlobalBase >> RegOffsetWidth) && global_reg_mapped(
              reg_offset
          )) begin
        decode_access.region = REGION_GLOBAL_REG;
      end
    end else if (32'(decode_access.line) < NUM_LINES) begin
      if ((line_offset >> RegOffsetWidth) == '0) begin
        if (line_reg_mapped(reg_offset)) begin
          decode_access.region = REGION_LINE_REG;
        end
      end else if (in_window(line_offset, TeqWindow, TeqWindowBits)) begin
        decode_access.region               = REGION_TABLE;
        decode_access.tbl_access.table_sel = TBL_TEQ;
        decode_access.tbl_access.bank      = line_offset[TeqBankSelectBit];
        decode_access.tbl_access.entry     = TableAddrWidth'(line_offset[TeqWindowBits-1:2]);
      end else if (in_window(line_offset, GainWindow, GainWindowBits)) begin
        decode_access.region               = REGION_TABLE;
        decode_access.tbl_access.table_sel = TBL_FGAIN;
        decode_access.tbl_access.entry     = TableAddrWidth'(line_offset[GainWindowBits-1:2]);
      end else if (in_window(line_offset, TrkWindow, TrkWindowBits)) begin
        decode_access.region               = REGION_TABLE;
        decode_access.tbl_access.table_sel = TBL_TRK;
        decode_access.tbl_access.entry     = TableAddrWidth'(line_offset[TrkWindowBits-1:2]);
      end else if (in_window(line_offset, CorWindow, CorWindowBits)) begin
        if ((32'(line_offset[CorWindowBits-1:2]) >> 1) < CorWords) begin
          decode_access.region                = REGION_TABLE;
          decode_access.tbl_access.table_sel  = TBL_COR;
          decode_access.tbl_access.entry      = TableAddrWidth'(line_offset[CorWindowBits-1:3]);
          decode_access.tbl_access.coef_word1 = line_offset[2];
        end
      end else if (in_window(line_offset, LoadWindow, LoadWindowBits)) begin
        decode_access.tbl_access.bank = line_offset[LoadBankSelectBit];
        if ((32'(line_offset[LoadBankSelectBit-1:2]) >> LoadWordShift) == 0) begin
          decode_access.region = REGION_TABLE;
          decode_access.tbl_access.table_sel = TBL_FLOAD;
          decode_access.tbl_access.entry = (TableAddrWidth'(decode_access.tbl_access.bank) << LoadWordShift) |
              TableAddrWidth'(line_offset[LoadBankSelectBit-1:2]);
        end
      end else if (in_window(line_offset, RefWindow, RefWindowBits)) begin
        if ((32'(line_offset[RefWindowBits-1:2]) >> RefWordShift) == 0) begin
          decode_access.region               = REGION_TABLE;
          decode_access.tbl_access.table_sel = TBL_REF;
          decode_access.tbl_access.entry     = TableAddrWidth'(line_offset[RefWindowBits-1:2]);
        end
      end else if (in_window(line_offset, FcoefWindow, FcoefWindowBits)) begin
        if ((32'(word_index) >> FcoefWordShift) == 0) begin
          decode_access.region                = REGION_TABLE;
          decode_access.tbl_access.table_sel  = TBL_FCOEF;
          decode_access.tbl_access.entry      = word_index >> 1;
          decode_access.tbl_access.coef_word1 = word_index[0];
        end
      end else if (in_window(line_offset, FaccWindow, FaccWindowBits)) begin
        if ((32'(facc_word_index) >> FaccWordShift) == 0) begin
          decode_access.region                = REGION_TABLE;
          decode_access.tbl_access.table_sel  = TBL_FACC;
          decode_access.tbl_access.entry      = facc_word_index >> 1;
          decode_access.tbl_access.coef_word1 = facc_word_index[0];
        end
      end
    end
  end

  // Setup phase capture
  // A transfer whose setup phase fell in reset is captured in the first cycle
  // out of reset, so it completes one cycle later than usual.
  assign access_capture = psel && !access_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
    end else if (access_capture) begin
      access_valid_q <= 1'b1;
    end else if (access_done) begin
      access_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else if (access_capture) begin
      access_q <= decode_access;
    end
  end

  // Response
  assign access_active = access_valid_q && psel && penable;

  always_comb begin
    access_done = 1'b0;
    pslverr     = 1'b0;
    prdata      = '0;
    if (access_active) begin
      unique case (access_q.region)
        REGION_LINE_REG, REGION_GLOBAL_REG: begin
          access_done = 1'b1;
          pslverr     = reg_apb_rsp.refused;
          prdata      = reg_apb_rsp.rdata;
        end
        REGION_TABLE: begin
          access_done = tbl_apb_ready;
          pslverr     = tbl_apb_ready && tbl_apb_rsp.refused;
          prdata      = tbl_apb_rsp.rdata;
        end
        default: begin
          access_done = 1'b1;
          pslverr     = 1'b1;
        end
      endcase
    end
  end

  assign pready = access_done;

  // Accesses to the blocks
  assign apb_reg_access = access_q.reg_access;
  assign apb_global_reg_valid = access_active && (access_q.region == REGION_GLOBAL_REG);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_valid
    assign apb_line_reg_valid[line] = access_active && (access_q.region == REGION_LINE_REG) &&
        (access_q.line == LineWidth'(line));
  end

  assign apb_tbl_access = access_q.tbl_access;
  assign apb_tbl_valid  = access_active && (access_q.region == REGION_TABLE);

endmodule
