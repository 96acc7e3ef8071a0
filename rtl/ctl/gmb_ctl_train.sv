// Training registers of one line: FEQ adaptation, error power, averaging and
// the correlation job
//
// The line block hands us every write with its own verdict still open. We
// refuse what touches a running training step, and the line ORs our verdict
// into its own, so a write goes ahead only if both accept it. The busy flags
// go back to the line, which also refuses slips, stuffs, offsets and frame
// changes while the correlation job runs, so that no pass sees its sample
// timing move.

module gmb_ctl_train
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  ctl_reg_access_t                    apb_reg_access,
    input  logic                               write_request,
    input  logic                               write_accept,
    input  logic                               soft_reset_accept,
    output logic                               train_refused,
    output logic            [ApbDataWidth-1:0] train_rdata,

    input gmb_feq_line_status_t                  feq_ctl_status,
    input logic                                  cor_ctl_busy,
    input logic                                  cor_ctl_done,
    input logic                                  cor_ctl_saturated,
    input logic                                  slv_ctl_busy,
    input logic                                  tseq_late,
    input logic                                  tseq_cor_start,
    input logic                                  tseq_train_start,
    input logic                 [EpochWidth-1:0] tseq_train_epoch,

    output gmb_feq_line_cfg_t ctl_feq_cfg,
    output gmb_feq_line_cmd_t ctl_feq_cmd,
    output gmb_cor_cfg_t      ctl_cor_cfg,
    output logic              ctl_cor_start,
    output logic              train_busy,
    output logic              epower_busy,
    output logic              cor_busy
);

  logic              [ApbDataWidth-1:0] wdata;
  logic                                 status_unused;
  logic                                 access_write_unused;
  logic                                 strobe_full;
  logic                                 cmd_write;
  logic                                 cmd_soft_reset;
  logic                                 cmd_train_start;
  logic                                 cmd_epower_start;
  logic                                 cmd_conflict;
  logic                                 train_start_accept;
  logic                                 epower_start_accept;
  logic                                 cor_start_accept;

  // FEQ registers
  gmb_feq_line_cfg_t                    feq_cfg_q;
  gmb_feq_line_cmd_t                    feq_cmd_q;
  logic              [ApbDataWidth-1:0] feq_train_word;
  logic              [ApbDataWidth-1:0] feq_scale_word;
  logic              [ApbDataWidth-1:0] feq_train_merged;
  logic              [ApbDataWidth-1:0] feq_scale_merged;
  logic              [ApbDataWidth-1:0] feq_train_status_word;

  // Correlator registers
  gmb_cor_cfg_t                         cor_cfg_q;
  logic                                 cor_start_q;
  logic                                 cor_done_q;
  logic              [ApbDataWidth-1:0] cor_cfg0_word;
  logic              [ApbDataWidth-1:0] cor_cfg1_word;
  logic              [ApbDataWidth-1:0] cor_cfg0_new;
  logic              [ApbDataWidth-1:0] cor_cfg1_new;
  logic                                 cor_cfg0_in_range;
  logic              [ApbDataWidth-1:0] cor_status_word;

  // The line block reads these itself
  assign access_write_unused = apb_reg_access.write;
  assign status_unused = feq_ctl_status.train_averaged ^ feq_ctl_status.coef_busy;

  assign wdata = apb_reg_access.wdata;
  assign strobe_full = &apb_reg_access.strb;

  // Command bits
  assign cmd_write = (apb_reg_access.reg_offset == RegCmd);
  assign cmd_soft_reset = wdata[CmdSoftResetBit];
  assign cmd_train_start = wdata[CmdTrainStartBit];
  assign cmd_epower_start = wdata[CmdEpowerStartBit];

  assign cmd_conflict = !cmd_soft_reset &&
      ((cmd_train_start && (cmd_epower_start || train_busy || epower_busy || tseq_late)) ||
       (cmd_epower_start && (epower_busy || train_busy || tseq_late)));

  // Correlator configuration after the byte strobes
  assign cor_cfg0_word = (ApbDataWidth'(cor_cfg_q.taps) << CorCfgTapsLow) |
      (ApbDataWidth'(cor_cfg_q.window) << CorCfgWindowLow) |
      (ApbDataWidth'(cor_cfg_q.delays) << CorCfgDelaysLow);
  assign cor_cfg1_word = (ApbDataWidth'(cor_cfg_q.delay0) << CorCfgDelay0Low) |
      (ApbDataWidth'(cor_cfg_q.periods_log2) << CorCfgPeriodsLow) |
      (ApbDataWidth'(cor_cfg_q.shift) << CorCfgShiftLow);
  assign cor_cfg0_new = strobe_merge(cor_cfg0_word, wdata, apb_reg_access.strb);
  assign cor_cfg1_new = strobe_merge(cor_cfg1_word, wdata, apb_reg_access.strb);
  assign cor_cfg0_in_range =
      (CorTapsWidth'(cor_cfg0_new >> CorCfgTapsLow) >= CorTapsWidth'(CorTapsMin)) &&
      (CorTapsWidth'(cor_cfg0_new >> CorCfgTapsLow) <= CorTapsWidth'(CorTapsMax)) &&
      (CorWindowWidth'(cor_cfg0_new >> CorCfgWindowLow) != '0) &&
      (CorWindowWidth'(cor_cfg0_new >> CorCfgWindowLow) <= CorWindowWidth'(CorWindowMax)) &&
      (CorDelaysWidth'(cor_cfg0_new >> CorCfgDelaysLow) != '0) &&
      (CorDelaysWidth'(cor_cfg0_new >> CorCfgDelaysLow) <= CorDelaysWidth'(CorDelaysMax));

  // Refusals
  always_comb begin
    train_refused = 1'b0;
    if (write_request) begin
      unique case (apb_reg_access.reg_offset)
        RegCmd: train_refused = cmd_conflict;
        RegFeqTrain: train_refused = train_busy || tseq_late;
        RegFeqScale: train_refused = train_busy;
        RegFeqEpower: train_refused = epower_busy;
        RegCorCfg0: train_refused = !cor_cfg0_in_range || cor_busy;
        RegCorCfg1: train_refused = cor_busy;
        RegCorCmd: train_refused = !strobe_full || slv_ctl_busy;
        RegFeqTrainStatus, RegCorStatus: train_refused = 1'b1;
        default: train_refused = 1'b0;
      endcase
    end
  end

  // Accepted commands
  assign train_start_accept = (write_accept && cmd_write && !cmd_soft_reset && cmd_train_start) ||
      tseq_train_start;
  assign epower_start_accept = write_accept && cmd_write && !cmd_soft_reset && cmd_epower_start;
  assign cor_start_accept = (write_accept && (apb_reg_access.reg_offset == RegCorCmd) &&
      wdata[CorCmdStartBit]) || tseq_cor_start;

  // FEQ registers
  assign feq_train_word = (ApbDataWidth'(feq_cfg_q.train_epoch) << FeqTrainEpochLow) |
      ApbDataWidth'(feq_cfg_q.train_log2);
  assign feq_scale_word = (ApbDataWidth'(feq_cfg_q.scale_exp) << FeqScaleExpLow) |
      ApbDataWidth'(feq_cfg_q.scale_mant);
  assign feq_train_merged = strobe_merge(feq_train_word, wdata, apb_reg_access.strb);
  assign feq_scale_merged = strobe_merge(feq_scale_word, wdata, apb_reg_access.strb);
  assign feq_train_status_word = (ApbDataWidth'(feq_ctl_status.train_symbols) << FeqTrainSymbolsLow) |
      ApbDataWidth'(feq_ctl_status.zero_count);

  // The sequencer's epoch goes last, although a FEQ_TRAIN write can never
  // meet it because the write is refused while the sequence runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feq_cfg_q <= '0;
    end else begin
      if (write_accept) begin
        unique case (apb_reg_access.reg_offset)
          RegFeqAdapt:
          feq_cfg_q.step <= FeqStepWidth'(strobe_merge(
              ApbDataWidth'(feq_cfg_q.step), wdata, apb_reg_access.strb
          ));
          RegFeqEpower:
          feq_cfg_q.epower_log2 <= FeqEpowerLog2Width'(strobe_merge(
              ApbDataWidth'(feq_cfg_q.epower_log2), wdata, apb_reg_access.strb
          ));
          RegFeqTrain: begin
            feq_cfg_q.train_log2  <= FeqTrainLog2Width'(feq_train_merged);
            feq_cfg_q.train_epoch <= EpochWidth'(feq_train_merged >> FeqTrainEpochLow);
          end
          RegFeqScale: begin
            feq_cfg_q.scale_mant <= FeqScaleMantWidth'(feq_scale_merged);
            feq_cfg_q.scale_exp  <= FeqScaleExpWidth'(feq_scale_merged >> FeqScaleExpLow);
          end
          default: ;
        endcase
      end
      if (tseq_train_start) begin
        feq_cfg_q.train_epoch <= tseq_train_epoch;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feq_cmd_q <= '0;
    end else begin
      feq_cmd_q.train_start  <= train_start_accept;
      feq_cmd_q.epower_start <= epower_start_accept;
    end
  end

  gmb_ctl_pending u_train_busy (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (train_start_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(feq_ctl_status.train_busy),
      .pending     (train_busy)
  );

  gmb_ctl_pending u_epower_busy (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (epower_start_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(feq_ctl_status.epower_busy),
      .pending     (epower_busy)
  );

  // Correlator registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_cfg_q.taps   <= CorTapsWidth'(CorTapsMin);
      cor_cfg_q.window <= CorWindowWidth'(1);
      cor_cfg_q.delays <= CorDelaysWidth'(1);
    end else if (write_accept && (apb_reg_access.reg_offset == RegCorCfg0)) begin
      cor_cfg_q.taps   <= CorTapsWidth'(cor_cfg0_new >> CorCfgTapsLow);
      cor_cfg_q.window <= CorWindowWidth'(cor_cfg0_new >> CorCfgWindowLow);
      cor_cfg_q.delays <= CorDelaysWidth'(cor_cfg0_new >> CorCfgDelaysLow);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_cfg_q.delay0       <= '0;
      cor_cfg_q.periods_log2 <= '0;
      cor_cfg_q.shift        <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegCorCfg1)) begin
      cor_cfg_q.delay0       <= CorDelay0Width'(cor_cfg1_new >> CorCfgDelay0Low);
      cor_cfg_q.periods_log2 <= CorPeriodsWidth'(cor_cfg1_new >> CorCfgPeriodsLow);
      cor_cfg_q.shift        <= CorShiftWidth'(cor_cfg1_new >> CorCfgShiftLow);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_start_q <= 1'b0;
    end else begin
      cor_start_q <= cor_start_accept;
    end
  end

  // The correlator shows busy two cycles after the accepted start, and our own
  // flag covers the gap for the refusals.
  gmb_ctl_pending u_cor_busy (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (cor_start_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(cor_ctl_busy),
      .pending     (cor_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_done_q <= 1'b0;
    end else if (cor_start_accept) begin
      cor_done_q <= 1'b0;
    end else if (cor_ctl_done) begin
      cor_done_q <= 1'b1;
    end
  end

  always_comb begin
    cor_status_word                        = '0;
    cor_status_word[CorStatusBusyBit]      = cor_busy;
    cor_status_word[CorStatusDoneBit]      = cor_done_q;
    cor_status_word[CorStatusSaturatedBit] = cor_ctl_saturated;
  end

  // Read data
  always_comb begin
    unique case (apb_reg_access.reg_offset)
      RegFeqAdapt: train_rdata = ApbDataWidth'(feq_cfg_q.step);
      RegFeqEpower: train_rdata = ApbDataWidth'(feq_cfg_q.epower_log2);
      RegFeqTrain: train_rdata = feq_train_word;
      RegFeqScale: train_rdata = feq_scale_word;
      RegFeqTrainStatus: train_rdata = feq_train_status_word;
      RegCorCfg0: train_rdata = cor_cfg0_word;
      RegCorCfg1: train_rdata = cor_cfg1_word;
      RegCorStatus: train_rdata = cor_status_word;
      default: train_rdata = '0;
    endcase
  end

  assign ctl_feq_cfg   = feq_cfg_q;
  assign ctl_feq_cmd   = feq_cmd_q;
  assign ctl_cor_cfg   = cor_cfg_q;
  assign ctl_cor_start = cor_start_q;

endmodule
