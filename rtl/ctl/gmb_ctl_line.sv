// Registers, commands, pending flags, interrupts and counters of one line
//
// Every write is judged against the line's pending flags in its access cycle,
// and an accepted command leaves as a one-cycle pulse on the next cycle. The
// pending flags combine the units' status with flags of our own, which cover
// the cycles before a unit shows a command and, for a bank switch, the time
// the switching sample spends in the TEQ. The training registers, the solver
// job and the training sequencer sit in blocks of their own, and a write goes
// ahead only if every block accepts it. The sequencer's commands act here like
// firmware writes accepted in the same cycle.

module gmb_ctl_line
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
  import gmb_slv_pkg::*;
#(
    parameter int unsigned LINE      = 0,
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    input  ctl_reg_access_t apb_reg_access,
    input  logic            apb_line_reg_valid,
    output ctl_reg_rsp_t    line_apb_rsp,

    input gmb_frm_status_t                     tim_ctl_status,
    input gmb_frm_event_t                      tim_ctl_event,
    input gmb_frm_event_t                      buf_ctl_event,
    input logic                                teq_ctl_bank_done,
    input logic                                buf_ctl_ref_pending,
    input logic                 [SeqWidth-1:0] buf_ctl_ref_count,
    input logic                                feq_ctl_load_swapped,
    input logic                                feq_ctl_load_bank,
    input logic                                feq_ctl_load_armed,
    input gmb_feq_line_status_t                feq_ctl_status,
    input gmb_feq_line_event_t                 feq_ctl_line_event,
    input logic                                cor_ctl_busy,
    input logic                                cor_ctl_done,
    input logic                                cor_ctl_saturated,
    input logic                                line_locked,
    input logic                                trk_ctl_slip,
    input logic                                trk_ctl_stuff,
    input logic                                trk_ctl_lock,
    input logic                                trk_ctl_lock_lost,

    output logic            line_slv_job_valid,
    output gmb_slv_job_t    line_slv_job,
    input  logic            slv_line_job_taken,
    input  logic            slv_line_job_refused,
    input  logic            slv_line_done,
    input  gmb_slv_result_t slv_ctl_result,

    output gmb_line_cfg_t                     ctl_line_cfg,
    output gmb_line_cmd_t                     ctl_line_cmd,
    output gmb_feq_line_cfg_t                 ctl_feq_cfg,
    output gmb_feq_line_cmd_t                 ctl_feq_cmd,
    output gmb_cor_cfg_t                      ctl_cor_cfg,
    output logic                              ctl_cor_start,
    output ctl_line_state_t                   line_tbl_state,
    output ctl_line_view_t                    line_view,
    output logic                              line_irq_pending,
    output logic              [VcxoWidth-1:0] line_vcxo_word
);

  localparam logic [Log2nWidth-1:0] Log2nReset = Log2nWidth'(LOG2N_MAX);
  localparam logic [Log2nWidth-1:0] Log2nLowest = Log2nWidth'(Log2nMin);
  localparam logic [Log2nWidth-1:0] Log2nHighest = Log2nWidth'(LOG2N_MAX);
  localparam logic [CeWidth-1:0] CeHighest = CeWidth'(CeMax);

  // The frame size in use is not shown in any register
  logic                                frame_in_use_unused;

  // Register state
  logic           [     CtrlWidth-1:0] ctrl_q;
  logic           [    Log2nWidth-1:0] frame_log2n_q;
  logic           [       CeWidth-1:0] frame_ce_q;
  logic           [ TeqShiftWidth-1:0] teq_shift_q;
  logic           [    SlopeWidth-1:0] slope_q;
  logic           [     VcxoWidth-1:0] vcxo_q;
  logic           [      SeqWidth-1:0] load_swap_seq_q;
  gmb_line_cmd_t                       cmd_q;

  // Access
  logic                                selected;
  logic                                write_request;
  logic                                write_accept;
  logic                                refused;
  logic                                strobe_full;
  logic           [  ApbDataWidth-1:0] wdata;
  logic           [  ApbDataWidth-1:0] rdata;
  logic                                train_refused;
  logic           [  ApbDataWidth-1:0] train_rdata;

  logic           [  ApbDataWidth-1:0] frame_word;
  logic           [    Log2nWidth-1:0] frame_log2n_new;
  logic           [       CeWidth-1:0] frame_ce_new;
  logic                                frame_in_range;

  // Commands
  logic                                cmd_soft_reset;
  logic                                cmd_slip;
  logic                                cmd_stuff;
  logic                                cmd_bank_switch;
  logic                                cmd_ref_send;
  logic                                cmd_conflict;
  logic                                soft_reset_accept;
  logic                                slip_accept;
  logic                                stuff_accept;
  logic                                bank_switch_accept;
  logic                                ref_send_accept;
  logic                                offset_accept;
  logic                                load_swap_accept;
  logic                                train_busy;
  logic                                epower_busy;
  logic                                cor_busy;
  logic                                tracking;
  logic                                trk_slip_issue;
  logic                                trk_stuff_issue;

  // Solver job and training sequence
  logic                                slv_refused;
  logic           [  ApbDataWidth-1:0] slv_rdata;
  logic                                slv_busy;
  logic                                slv_hold;
  logic                                slv_done_event;
  logic                                slv_failed_event;
  logic                                job_end;
  logic                                job_ok;
  logic           [CorDelay0Width-1:0] slv_delay;
  logic                                seq_refused;
  logic           [  ApbDataWidth-1:0] seq_rdata;
  ctl_tseq_cmd_t                       tseq_cmd;
  ctl_tseq_data_t                      data_mode;
  logic                                tseq_busy;
  logic                                tseq_late;
  logic                                tseq_done_event;
  logic                                tseq_failed_event;
  logic                                seq_irq_pending;
  logic                                reg_irq_pending;
  logic                                disable_accept;
  logic                                bank_switch_issue;
  logic                                offset_issue;
  logic                                ref_send_issue;
  logic                                load_swap_issue;
  logic           [     CtrlWidth-1:0] ctrl_new;

  // Pending flags
  logic                                slip_pending;
  logic                                stuff_pending;
  logic                                offset_pending;
  logic                                ref_pending;
  logic                                load_armed;
  logic                                bank_requested_q;
  logic                                bank_in_teq_q;
  logic                                bank_pending;

  // Status, interrupts and counters
  gmb_frm_event_t                      line_event;
  logic           [  ApbDataWidth-1:0] status_word;
  logic           [  LineIrqWidth-1:0] irq_event;
  logic           [  LineIrqWidth-1:0] irq_status;
  logic           [  LineIrqWidth-1:0] irq_enable;
  logic           [  CounterWidth-1:0] drop_count;
  logic           [  CounterWidth-1:0] sent_count;
  logic           [  CounterWidth-1:0] stuff_refused_count;

  assign frame_in_use_unused = ^tim_ctl_status.log2n;

  // Access decode
  assign selected = apb_line_reg_valid;
  assign write_request = selected && apb_reg_access.write;
  assign write_accept = write_request && !refused;
  assign strobe_full = &apb_reg_access.strb;
  assign wdata = apb_reg_access.wdata;
  assign tracking = ctrl_q[CtrlTrackBit];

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

  // Command bits
  assign cmd_soft_reset = wdata[CmdSoftResetBit];
  assign cmd_slip = wdata[CmdSlipBit];
  assign cmd_stuff = wdata[CmdStuffBit];
  assign cmd_bank_switch = wdata[CmdBankSwitchBit];
  assign cmd_ref_send = wdata[CmdRefSendBit];

  assign cmd_conflict = !cmd_soft_reset &&
      ((cmd_slip && cmd_stuff) ||
       ((cmd_slip || cmd_stuff) && (slip_pending || stuff_pending || cor_busy || tracking)) ||
       (cmd_bank_switch && (bank_pending || slv_hold)) ||
       (cmd_ref_send && (ref_pending || tseq_late)));

  // Refusals
  always_comb begin
    refused = 1'b0;
    if (write_request) begin
      unique case (apb_reg_access.reg_offset)
        RegCmd: refused = !strobe_full || cmd_conflict || train_refused;
        RegOffset: refused = !strobe_full || offset_pending || cor_busy || tseq_busy;
        RegLoadSwap: refused = !strobe_full || load_armed || tseq_late;
        RegFrame: refused = !frame_in_range || cor_busy || tseq_late;
        RegVcxo: refused = tracking;
        RegStatus, RegSeq, RegDropCount, RegSentCount, RegStuffRefusedCount: refused = 1'b1;
        default: refused = train_refused || slv_refused || seq_refused;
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

  // The sequencer's switch carries its offset, and both apply at one period
  // start. Firmware's own switch and offset are refused while it runs, and so
  // are its reference sends and loading swaps once the sequence goes past
  // SWITCH.
  assign bank_switch_issue = bank_switch_accept || tseq_cmd.bank_switch;
  assign offset_issue = offset_accept || tseq_cmd.bank_switch;
  assign ref_send_issue = ref_send_accept || tseq_cmd.ref_send;
  assign load_swap_issue = load_swap_accept || tseq_cmd.load_arm;

  assign ctrl_new = CtrlWidth'(strobe_merge(ApbDataWidth'(ctrl_q), wdata, apb_reg_access.strb));
  assign disable_accept = write_accept && (apb_reg_access.reg_offset == RegCtrl) &&
      !ctrl_new[CtrlEnableBit];

  // Tracker requests
  // While TRACK is set only the tracker moves the window. A request that meets
  // a pending slip or stuff, the correlator's hold or a soft reset is dropped,
  // so no period start of the tags shows it.
  assign trk_slip_issue = trk_ctl_slip && tracking && !slip_pending && !stuff_pending &&
      !cor_busy && !soft_reset_accept;
  assign trk_stuff_issue = trk_ctl_stuff && tracking && !slip_pending && !stuff_pending &&
      !cor_busy && !soft_reset_accept;

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      if (write_accept && (apb_reg_access.reg_offset == RegCtrl)) begin
        ctrl_q <= ctrl_new;
      end
      if (tseq_cmd.adapt_set) begin
        ctrl_q[CtrlAdaptBit] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_log2n_q <= Log2nReset;
      frame_ce_q    <= '0;
    end else if (tseq_cmd.frame_load) begin
      frame_log2n_q <= tseq_cmd.frame_log2n;
      frame_ce_q    <= tseq_cmd.frame_ce;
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
    end else if (tseq_cmd.load_arm) begin
      load_swap_seq_q <= tseq_cmd.load_seq;
    end else if (load_swap_accept) begin
      load_swap_seq_q <= wdata[SeqWidth-1:0];
    end
  end

  // Training registers
  gmb_ctl_train u_train (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_reg_access   (apb_reg_access),
      .write_request    (write_request),
      .write_accept     (write_accept),
      .soft_reset_accept(soft_reset_accept),
      .train_refused    (train_refused),
      .train_rdata      (train_rdata),
      .feq_ctl_status   (feq_ctl_status),
      .cor_ctl_busy     (cor_ctl_busy),
      .cor_ctl_done     (cor_ctl_done),
      .cor_ctl_saturated(cor_ctl_saturated),
      .slv_ctl_busy     (slv_hold),
      .tseq_late        (tseq_late),
      .tseq_cor_start   (tseq_cmd.cor_start),
      .tseq_train_start (tseq_cmd.train_start),
      .tseq_train_epoch (tseq_cmd.train_epoch),
      .ctl_feq_cfg      (ctl_feq_cfg),
      .ctl_feq_cmd      (ctl_feq_cmd),
      .ctl_cor_cfg      (ctl_cor_cfg),
      .ctl_cor_start    (ctl_cor_start),
      .train_busy       (train_busy),
      .epower_busy      (epower_busy),
      .cor_busy         (cor_busy)
  );

  // Solver job
  gmb_ctl_slv #(
      .LINE(LINE)
  ) u_slv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_reg_access      (apb_reg_access),
      .write_request       (write_request),
      .write_accept        (write_accept),
      .soft_reset_accept   (soft_reset_accept),
      .slv_refused         (slv_refused),
      .slv_rdata           (slv_rdata),
      .line_gen            (tim_ctl_status.gen),
      .bank_pending        (bank_pending),
      .cor_busy            (cor_busy),
      .tseq_job_start      (tseq_cmd.job_start),
      .tseq_busy           (tseq_busy),
      .line_slv_job_valid  (line_slv_job_valid),
      .line_slv_job        (line_slv_job),
      .slv_line_job_taken  (slv_line_job_taken),
      .slv_line_job_refused(slv_line_job_refused),
      .slv_line_done       (slv_line_done),
      .slv_ctl_result      (slv_ctl_result),
      .slv_busy            (slv_busy),
      .slv_done_event      (slv_done_event),
      .slv_failed_event    (slv_failed_event),
      .job_end             (job_end),
      .job_ok              (job_ok),
      .slv_delay           (slv_delay)
  );

  assign slv_hold = slv_busy || tseq_busy;

  // Training sequence
  gmb_ctl_seq #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_reg_access   (apb_reg_access),
      .write_request    (write_request),
      .write_accept     (write_accept),
      .soft_reset_accept(soft_reset_accept),
      .disable_accept   (disable_accept),
      .seq_refused      (seq_refused),
      .seq_rdata        (seq_rdata),
      .line_enable      (ctrl_q[CtrlEnableBit]),
      .slv_busy         (slv_busy),
      .bank_pending     (bank_pending),
      .offset_pending   (offset_pending),
      .cor_busy         (cor_busy),
      .train_busy       (train_busy),
      .epower_busy      (epower_busy),
      .train_averaged   (feq_ctl_status.train_averaged),
      .ref_pending      (ref_pending),
      .frame_pending    (tim_ctl_status.frame_pending),
      .load_armed       (load_armed),
      .frame_log2n      (frame_log2n_q),
      .frame_ce         (frame_ce_q),
      .slv_delay        (slv_delay),
      .line_epoch       (tim_ctl_status.epoch),
      .line_seq         (tim_ctl_status.seq),
      .line_locked      (line_locked),
      .cor_ctl_done     (cor_ctl_done),
      .cor_ctl_saturated(cor_ctl_saturated),
      .job_end          (job_end),
      .job_ok           (job_ok),
      .train_done       (feq_ctl_line_event.train_done),
      .frame_applied    (line_event.frame_applied),
      .load_swapped     (feq_ctl_load_swapped),
      .tseq_cmd         (tseq_cmd),
      .data_mode        (data_mode),
      .tseq_busy        (tseq_busy),
      .tseq_late        (tseq_late),
      .tseq_done_event  (tseq_done_event),
      .tseq_failed_event(tseq_failed_event),
      .seq_irq_pending  (seq_irq_pending)
  );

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
      cmd_q.slip          <= slip_accept || trk_slip_issue;
      cmd_q.stuff         <= stuff_accept || trk_stuff_issue;
      cmd_q.bank_switch   <= bank_switch_issue;
      cmd_q.offset_load   <= offset_issue;
      cmd_q.ref_send      <= ref_send_issue;
      cmd_q.load_swap_arm <= load_swap_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q.offset <= '0;
    end else if (tseq_cmd.bank_switch) begin
      cmd_q.offset <= tseq_cmd.offset;
    end else if (offset_accept) begin
      cmd_q.offset <= wdata[OffsetWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q.load_swap_seq <= '0;
    end else if (tseq_cmd.load_arm) begin
      cmd_q.load_swap_seq <= tseq_cmd.load_seq;
    end else if (load_swap_accept) begin
      cmd_q.load_swap_seq <= wdata[SeqWidth-1:0];
    end
  end

  // Pending flags
  gmb_ctl_pending u_slip_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (slip_accept || trk_slip_issue),
      .cancel      (soft_reset_accept),
      .unit_pending(tim_ctl_status.slip_pending),
      .pending     (slip_pending)
  );

  gmb_ctl_pending u_stuff_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (stuff_accept || trk_stuff_issue),
      .cancel      (soft_reset_accept),
      .unit_pending(tim_ctl_status.stuff_pending),
      .pending     (stuff_pending)
  );

  gmb_ctl_pending u_offset_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (offset_issue),
      .cancel      (soft_reset_accept),
      .unit_pending(tim_ctl_status.offset_pending),
      .pending     (offset_pending)
  );

  gmb_ctl_pending u_ref_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (ref_send_issue),
      .cancel      (soft_reset_accept),
      .unit_pending(buf_ctl_ref_pending),
      .pending     (ref_pending)
  );

  gmb_ctl_pending u_load_armed (
      .clk         (clk),
      .rst_n       (rst_n),
      .command     (load_swap_issue),
      .cancel      (soft_reset_accept),
      .unit_pending(feq_ctl_load_armed),
      .pending     (load_armed)
  );

  // Bank switch in flight
  // A switch is pending from the command until the timing stage applies it,
  // and then until its first sample leaves the TEQ. A soft reset cancels only
  // a switch that has not been applied, because an applied one still has its
  // sample in the TEQ pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_requested_q <= 1'b0;
    end else if (bank_switch_issue) begin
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
    irq_event[LineIrqTrainDone]     = feq_ctl_line_event.train_done;
    irq_event[LineIrqEpowerDone]    = feq_ctl_line_event.epower_done;
    irq_event[LineIrqCorDone]       = cor_ctl_done;
    irq_event[LineIrqLock]          = trk_ctl_lock;
    irq_event[LineIrqLockLost]      = trk_ctl_lock_lost;
    irq_event[LineIrqSlvDone]       = slv_done_event;
    irq_event[LineIrqSlvFailed]     = slv_failed_event;
    irq_event[LineIrqTseqDone]      = tseq_done_event;
    irq_event[LineIrqTseqFailed]    = tseq_failed_event;
  end

  gmb_ctl_irq #(
      .WIDTH(LineIrqWidth),
      .USED (LineIrqUsed)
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
      .pending     (reg_irq_pending)
  );

  assign line_irq_pending = reg_irq_pending || seq_irq_pending;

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
    status_word[StatusTrainBusyBit]         = train_busy;
    status_word[StatusTrainAveragedBit]     = feq_ctl_status.train_averaged;
    status_word[StatusEpowerBusyBit]        = epower_busy;
    status_word[StatusCoefBusyBit]          = feq_ctl_status.coef_busy;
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
      default: rdata = train_rdata | slv_rdata | seq_rdata;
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

  assign line_tbl_state.enable = ctrl_q[CtrlEnableBit];
  assign line_tbl_state.adapt = ctrl_q[CtrlAdaptBit];
  assign line_tbl_state.coef_busy = feq_ctl_status.coef_busy;
  assign line_tbl_state.active_bank = tim_ctl_status.active_bank;
  assign line_tbl_state.bank_pending = bank_pending;
  assign line_tbl_state.ref_pending = ref_pending;
  assign line_tbl_state.active_load_bank = feq_ctl_load_bank;
  assign line_tbl_state.load_armed = load_armed;
  assign line_tbl_state.cor_busy = cor_busy;
  assign line_tbl_state.slv_busy = slv_hold;

  assign line_view.enable = ctrl_q[CtrlEnableBit];
  assign line_view.tseq_busy = tseq_busy;
  assign line_view.tseq_late = tseq_late;
  assign line_view.slv_busy = slv_busy;
  assign line_view.bank_pending = bank_pending;
  assign line_view.offset_pending = offset_pending;
  assign line_view.frame_pending = tim_ctl_status.frame_pending;
  assign line_view.cor_busy = cor_busy;
  assign line_view.train_busy = train_busy;
  assign line_view.epower_busy = epower_busy;
  assign line_view.train_averaged = feq_ctl_status.train_averaged;
  assign line_view.ref_pending = ref_pending;
  assign line_view.load_armed = load_armed;
  assign line_view.data_swap = data_mode.swap;
  assign line_view.data_adapt = data_mode.adapt;
  assign line_view.data_frame_same = (data_mode.log2n == frame_log2n_q) &&
      (data_mode.ce == frame_ce_q);
  assign line_view.tseq_cmd = tseq_cmd;

  assign line_vcxo_word = vcxo_q;

endmodule
