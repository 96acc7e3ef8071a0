// Registers, commands, pending flags, interrupts and counters of one line
//
// Every write is judged against the line's pending flags in its access cycle,
// and an accepted command leaves as a one-cycle pulse on the next cycle. The
// pending flags combine the units' status with flags of our own, which cover
// the cycles before a unit shows a command and, for a bank switch, the time
// the switching sample spends in the TEQ. While the line's correlation job
// runs, slips, stuffs, offsets and frame changes are refused so that no pass
// sees its sample timing move.

module gmb_ctl_line
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
  import gmb_ctl_pkg::*;
#(
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    input  ctl_reg_access_t apb_reg_access,
    input  logic            apb_line_reg_valid,
    output ctl_reg_rsp_t    line_apb_rsp,

    input gmb_frm_status_t                tim_ctl_status,
    input gmb_frm_event_t                 tim_ctl_event,
    input gmb_frm_event_t                 buf_ctl_event,
    input logic                           teq_ctl_bank_done,
    input logic                           buf_ctl_ref_pending,
    input logic            [SeqWidth-1:0] buf_ctl_ref_count,
    input logic                           feq_ctl_load_swapped,
    input logic                           feq_ctl_load_bank,
    input logic                           feq_ctl_load_armed,
    input logic                           cor_ctl_busy,
    input logic                           cor_ctl_done,
    input logic                           cor_ctl_saturated,
    input logic                           slv_ctl_busy,

    output gmb_line_cfg_t                   ctl_line_cfg,
    output gmb_line_cmd_t                   ctl_line_cmd,
    output gmb_cor_cfg_t                    ctl_cor_cfg,
    output logic                            ctl_cor_start,
    output ctl_line_state_t                 line_tbl_state,
    output logic                            line_irq_pending,
    output logic            [VcxoWidth-1:0] line_vcxo_word
);

  localparam logic [Log2nWidth-1:0] Log2nReset = Log2nWidth'(LOG2N_MAX);
  localparam logic [Log2nWidth-1:0] Log2nLowest = Log2nWidth'(Log2nMin);
  localparam logic [Log2nWidth-1:0] Log2nHighest = Log2nWidth'(LOG2N_MAX);
  localparam logic [CeWidth-1:0] CeHighest = CeWidth'(CeMax);

  // The frame size in use is not shown in any register
  logic                               frame_in_use_unused;

  // Register state
  logic           [    CtrlWidth-1:0] ctrl_q;
  logic           [   Log2nWidth-1:0] frame_log2n_q;
  logic           [      CeWidth-1:0] frame_ce_q;
  logic           [TeqShiftWidth-1:0] teq_shift_q;
  logic           [   SlopeWidth-1:0] slope_q;
  logic           [    VcxoWidth-1:0] vcxo_q;
  logic           [     SeqWidth-1:0] load_swap_seq_q;
  gmb_line_cmd_t                      cmd_q;
  gmb_cor_cfg_t                       cor_cfg_q;
  logic                               cor_start_q;
  logic                               cor_done_q;

  // Access
  logic                               selected;
  logic                               write_request;
  logic                               write_accept;
  logic                               refused;
  logic                               strobe_full;
  logic           [ ApbDataWidth-1:0] wdata;
  logic           [ ApbDataWidth-1:0] rdata;

  logic           [ ApbDataWidth-1:0] frame_word;
  logic           [   Log2nWidth-1:0] frame_log2n_new;
  logic           [      CeWidth-1:0] frame_ce_new;
  logic                               frame_in_range;

  logic           [ ApbDataWidth-1:0] cor_cfg0_word;
  logic           [ ApbDataWidth-1:0] cor_cfg1_word;
  logic           [ ApbDataWidth-1:0] cor_cfg0_new;
  logic           [ ApbDataWidth-1:0] cor_cfg1_new;
  logic                               cor_cfg0_in_range;
  logic                               cor_start_accept;
  logic                               cor_busy;
  logic           [ ApbDataWidth-1:0] cor_status_word;

  // Commands
  logic                               cmd_soft_reset;
  logic                               cmd_slip;
  logic                               cmd_stuff;
  logic                               cmd_bank_switch;
  logic                               cmd_ref_send;
  logic                               cmd_conflict;
  logic                               soft_reset_accept;
  logic                               slip_accept;
  logic                               stuff_accept;
  logic                               bank_switch_accept;
  logic                               ref_send_accept;
  logic                               offset_accept;
  logic                               load_swap_accept;

  // Pending flags
  logic                               slip_pending;
  logic                               stuff_pending;
  logic                               offset_pending;
  logic                               ref_pending;
  logic                               load_armed;
  logic                               bank_requested_q;
  logic                               bank_in_teq_q;
  logic                               bank_pending;

  // Status, interrupts and counters
  gmb_frm_event_t                     line_event;
  logic           [ ApbDataWidth-1:0] status_word;
  logic           [ LineIrqWidth-1:0] irq_event;
  logic           [ LineIrqWidth-1:0] irq_status;
  logic           [ LineIrqWidth-1:0] irq_enable;
  logic           [ CounterWidth-1:0] drop_count;
  logic           [ CounterWidth-1:0] sent_count;
  logic           [ CounterWidth-1:0] stuff_refused_count;

  assign frame_in_use_unused = ^tim_ctl_status.log2n;

  // Access decode
  assign selected = apb_line_reg_valid;
  assign write_request = selected && apb_reg_access.write;
  assign write_accept = write_request && !refused;
  assign strobe_full = &apb_reg_access.strb;
  assign wdata = apb_reg_access.wdata;

  // Frame value after the byte strobes
  assign frame_word = (ApbDataWidth'(frame_ce_q) << FrameCeLow) |
      (ApbDataWidth'(frame_log2n_q) << FrameLog2nLow);
  assign frame_log2n_new = Log2nWidth'(strobe_merge(
      frame_word, wdata, apb_reg_access.strb
  ) >> FrameLog2nLow);
  assign frame_ce_new = CeWidth'(strobe_merge(
      frame_word, wdata, apb_reg_access.strb
  ) >> FrameCeLow);
  assign frame_in_range = (frame_log2n_new >= Log2nLowest) && (frame_log2n_new <= Log2nHighest) &&
      (frame_ce_new <= CeHighest);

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

  // Command bits
  assign cmd_soft_reset = wdata[CmdSoftResetBit];
  assign cmd_slip = wdata[CmdSlipBit];
  assign cmd_stuff = wdata[CmdStuffBit];
  assign cmd_bank_switch = wdata[CmdBankSwitchBit];
  assign cmd_ref_send = wdata[CmdRefSendBit];

  assign cmd_conflict = !cmd_soft_reset &&
      ((cmd_slip && cmd_stuff) ||
       ((cmd_slip || cmd_stuff) && (slip_pending || stuff_pending || cor_busy)) ||
       (cmd_bank_switch && bank_pending) ||
       (cmd_ref_send && ref_pending));

  // Refusals
  always_comb begin
    refused = 1'b0;
    if (write_request) begin
      unique case (apb_reg_access.reg_offset)
        RegCmd: refused = !strobe_full || cmd_conflict;
        RegOffset: refused = !strobe_full || offset_pending || cor_busy;
        RegLoadSwap: refused = !strobe_full || load_armed;
        RegFrame: refused = !frame_in_range || cor_busy;
        RegCorCfg0: refused = !cor_cfg0_in_range || cor_busy;
        RegCorCfg1: refused = cor_busy;
        RegCorCmd: refused = !strobe_full || slv_ctl_busy;
        RegStatus, RegSeq, RegDropCount, RegSentCount, RegStuffRefusedCount, RegCorStatus:
        refused = 1'b1;
        default: refused = 1'b0;
      endcase
    end
  end

  // Accepted commands
  assign soft_reset_accept = write_accept && (apb_reg_access.reg_offset == RegCmd) && cmd_soft_reset;
  assign slip_accept = write_accept && (apb_reg_access.reg_offset == RegCmd) && !cmd_soft_reset &&
      cmd_slip;
  assign stuff_accept = write_accept && (apb_reg_access.reg_offset == RegCmd) && !cmd_soft_reset &&
      cmd_stuff;
  assign bank_switch_accept = write_accept && (apb_reg_access.reg_offset == RegCmd) &&
      !cmd_soft_reset && cmd_bank_switch;
  assign ref_send_accept = write_accept && (apb_reg_access.reg_offset == RegCmd) && !cmd_soft_reset &&
      cmd_ref_send;
  assign offset_accept = write_accept && (apb_reg_access.reg_offset == RegOffset);
  assign load_swap_accept = write_accept && (apb_reg_access.reg_offset == RegLoadSwap);
  assign cor_start_accept = write_accept && (apb_reg_access.reg_offset == RegCorCmd) &&
      wdata[CorCmdStartBit];

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegCtrl)) begin
      ctrl_q <= CtrlWidth'(strobe_merge(ApbDataWidth'(ctrl_q), wdata, apb_reg_access.strb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_log2n_q <= Log2nReset;
      frame_ce_q    <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegFrame)) begin
      frame_log2n_q <= frame_log2n_new;
      frame_ce_q    <= frame_ce_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      teq_shift_q <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegTeq)) begin
      teq_shift_q <=
          TeqShiftWidth'(strobe_merge(ApbDataWidth'(teq_shift_q), wdata, apb_reg_access.strb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_q <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegSlope)) begin
      slope_q <= strobe_merge(slope_q, wdata, apb_reg_access.strb);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vcxo_q <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegVcxo)) begin
      vcxo_q <= VcxoWidth'(strobe_merge(ApbDataWidth'(vcxo_q), wdata, apb_reg_access.strb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_swap_seq_q <= '0;
    end else if (load_swap_accept) begin
      load_swap_seq_q <= wdata[SeqWidth-1:0];
    end
  end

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

  // Command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q.soft_reset    <= 1'b0;
      cmd_q.slip          <= 1'b0;
      cmd_q.stuff         <= 1'b0;
      cmd_q.bank_switch   <= 1'b0;
      cmd_q.offset_load   <= 1'b0;
      cmd_q.ref_send      <= 1'b0;
      cmd_q.load_swap_arm <= 1'b0;
    end else begin
      cmd_q.soft_reset    <= soft_reset_accept;
      cmd_q.slip          <= slip_accept;
      cmd_q.stuff         <= stuff_accept;
      cmd_q.bank_switch   <= bank_switch_accept;
      cmd_q.offset_load   <= offset_accept;
      cmd_q.ref_send      <= ref_send_accept;
      cmd_q.load_swap_arm <= load_swap_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_start_q <= 1'b0;
    end else begin
      cor_start_q <= cor_start_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q.offset <= '0;
    end else if (offset_accept) begin
      cmd_q.offset <= wdata[OffsetWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q.load_swap_seq <= '0;
    end else if (load_swap_accept) begin
      cmd_q.load_swap_seq <= wdata[SeqWidth-1:0];
    end
  end

  // Pending flags
  gmb_ctl_pending u_slip_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (slip_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(tim_ctl_status.slip_pending),
      .pending     (slip_pending)
  );

  gmb_ctl_pending u_stuff_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (stuff_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(tim_ctl_status.stuff_pending),
      .pending     (stuff_pending)
  );

  gmb_ctl_pending u_offset_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (offset_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(tim_ctl_status.offset_pending),
      .pending     (offset_pending)
  );

  gmb_ctl_pending u_ref_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (ref_send_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(buf_ctl_ref_pending),
      .pending     (ref_pending)
  );

  gmb_ctl_pending u_load_armed (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (load_swap_accept),
      .cancel      (soft_reset_accept),
      .unit_pending(feq_ctl_load_armed),
      .pending     (load_armed)
  );

  // Correlation job
  // The correlator shows busy two cycles after the accepted start, and the
  // pending flag covers the gap for the refusals.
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

  // Bank switch in flight
  // A switch is pending from the command until the timing stage applies it,
  // and then until its first sample leaves the TEQ. A soft reset cancels only
  // a switch that has not been applied, because an applied one still has its
  // sample in the TEQ pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_requested_q <= 1'b0;
    end else if (bank_switch_accept) begin
      bank_requested_q <= 1'b1;
    end else if (soft_reset_accept || tim_ctl_event.bank_switched) begin
      bank_requested_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_in_teq_q <= 1'b0;
    end else if (tim_ctl_event.bank_switched) begin
      bank_in_teq_q <= 1'b1;
    end else if (teq_ctl_bank_done) begin
      bank_in_teq_q <= 1'b0;
    end
  end

  assign bank_pending = bank_requested_q || bank_in_teq_q || tim_ctl_status.bank_pending;

  // Interrupts
  assign line_event   = tim_ctl_event | buf_ctl_event;

  always_comb begin
    irq_event                       = '0;
    irq_event[LineIrqSymDrop]       = line_event.sym_drop;
    irq_event[LineIrqStuffRefused]  = line_event.stuff_refused;
    irq_event[LineIrqBankSwitched]  = line_event.bank_switched;
    irq_event[LineIrqLoadSwapped]   = feq_ctl_load_swapped;
    irq_event[LineIrqFrameApplied]  = line_event.frame_applied;
    irq_event[LineIrqOffsetApplied] = line_event.offset_applied;
    irq_event[LineIrqRefSent]       = line_event.ref_sent;
    irq_event[LineIrqCorDone]       = cor_ctl_done;
  end

  gmb_ctl_irq #(
      .WIDTH(LineIrqWidth)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .irq_event   (irq_event),
      .status_write(write_accept && (apb_reg_access.reg_offset == RegLineIrqStatus)),
      .enable_write(write_accept && (apb_reg_access.reg_offset == RegLineIrqEnable)),
      .wdata       (wdata),
      .strb        (apb_reg_access.strb),
      .status      (irq_status),
      .enable      (irq_enable),
      .pending     (line_irq_pending)
  );

  // Counters
  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_drop_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(line_event.sym_drop),
      .count    (drop_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_sent_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(line_event.sym_sent),
      .count    (sent_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_stuff_refused_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(line_event.stuff_refused),
      .count    (stuff_refused_count)
  );

  // Status word
  always_comb begin
    status_word                             = '0;
    status_word[StatusActiveBankBit]        = tim_ctl_status.active_bank;
    status_word[StatusBankPendingBit]       = bank_pending;
    status_word[StatusSlipPendingBit]       = slip_pending;
    status_word[StatusStuffPendingBit]      = stuff_pending;
    status_word[StatusOffsetPendingBit]     = offset_pending;
    status_word[StatusFramePendingBit]      = tim_ctl_status.frame_pending;
    status_word[StatusRefPendingBit]        = ref_pending;
    status_word[StatusLoadArmedBit]         = load_armed;
    status_word[StatusActiveLoadBankBit]    = feq_ctl_load_bank;
    status_word[StatusGenLow+:GenWidth]     = tim_ctl_status.gen;
    status_word[StatusEpochLow+:EpochWidth] = tim_ctl_status.epoch;
  end

  // Read data
  always_comb begin
    unique case (apb_reg_access.reg_offset)
      RegCtrl: rdata = ApbDataWidth'(ctrl_q);
      RegFrame: rdata = frame_word;
      RegTeq: rdata = ApbDataWidth'(teq_shift_q);
      RegSlope: rdata = slope_q;
      RegVcxo: rdata = ApbDataWidth'(vcxo_q);
      RegLoadSwap: rdata = ApbDataWidth'(load_swap_seq_q);
      RegStatus: rdata = status_word;
      RegSeq:
      rdata = (ApbDataWidth'(buf_ctl_ref_count) << SeqRefCountLow) |
          ApbDataWidth'(tim_ctl_status.seq);
      RegLineIrqStatus: rdata = ApbDataWidth'(irq_status);
      RegLineIrqEnable: rdata = ApbDataWidth'(irq_enable);
      RegDropCount: rdata = drop_count;
      RegSentCount: rdata = sent_count;
      RegStuffRefusedCount: rdata = stuff_refused_count;
      RegCorCfg0: rdata = cor_cfg0_word;
      RegCorCfg1: rdata = cor_cfg1_word;
      RegCorStatus: rdata = cor_status_word;
      default: rdata = '0;
    endcase
  end

  assign line_apb_rsp.rdata = (selected && !apb_reg_access.write) ? rdata : '0;
  assign line_apb_rsp.refused = refused;

  // Outputs
  assign ctl_line_cfg.enable = ctrl_q[CtrlEnableBit];
  assign ctl_line_cfg.adapt = ctrl_q[CtrlAdaptBit];
  assign ctl_line_cfg.track = ctrl_q[CtrlTrackBit];
  assign ctl_line_cfg.log2n = frame_log2n_q;
  assign ctl_line_cfg.ce = frame_ce_q;
  assign ctl_line_cfg.teq_shift = teq_shift_q;
  assign ctl_line_cfg.slope = slope_q;

  assign ctl_line_cmd = cmd_q;
  assign ctl_cor_cfg = cor_cfg_q;
  assign ctl_cor_start = cor_start_q;

  assign line_tbl_state.enable = ctrl_q[CtrlEnableBit];
  assign line_tbl_state.adapt = ctrl_q[CtrlAdaptBit];
  assign line_tbl_state.active_bank = tim_ctl_status.active_bank;
  assign line_tbl_state.bank_pending = bank_pending;
  assign line_tbl_state.ref_pending = ref_pending;
  assign line_tbl_state.active_load_bank = feq_ctl_load_bank;
  assign line_tbl_state.load_armed = load_armed;
  assign line_tbl_state.cor_busy = cor_busy;
  assign line_tbl_state.slv_busy = slv_ctl_busy;

  assign line_vcxo_word = vcxo_q;

endmodule
