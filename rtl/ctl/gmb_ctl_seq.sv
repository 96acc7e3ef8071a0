// Training sequencer registers of one line
//
// We judge writes to the sequencer's own registers and the start of a
// sequence against the line's state, and the line ORs our verdict into its
// own. The start takes its step range from the same write. The sequencer's
// per-step events have a status and enable register of their own.

module gmb_ctl_seq
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
#(
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    input  ctl_reg_access_t                    apb_reg_access,
    input  logic                               write_request,
    input  logic                               write_accept,
    input  logic                               soft_reset_accept,
    input  logic                               disable_accept,
    output logic                               seq_refused,
    output logic            [ApbDataWidth-1:0] seq_rdata,

    input logic                      line_enable,
    input logic                      slv_busy,
    input logic                      bank_pending,
    input logic                      offset_pending,
    input logic                      cor_busy,
    input logic                      train_busy,
    input logic                      epower_busy,
    input logic                      train_averaged,
    input logic                      ref_pending,
    input logic                      frame_pending,
    input logic                      load_armed,
    input logic [    Log2nWidth-1:0] frame_log2n,
    input logic [       CeWidth-1:0] frame_ce,
    input logic [CorDelay0Width-1:0] slv_delay,
    input logic [    EpochWidth-1:0] line_epoch,
    input logic [      SeqWidth-1:0] line_seq,

    input logic line_locked,
    input logic cor_ctl_done,
    input logic cor_ctl_saturated,
    input logic job_end,
    input logic job_ok,
    input logic train_done,
    input logic frame_applied,
    input logic load_swapped,

    output ctl_tseq_cmd_t  tseq_cmd,
    output ctl_tseq_data_t data_mode,
    output logic           tseq_busy,
    output logic           tseq_late,
    output logic           tseq_done_event,
    output logic           tseq_failed_event,
    output logic           seq_irq_pending
);

  localparam logic [Log2nWidth-1:0] Log2nLowest = Log2nWidth'(Log2nMin);
  localparam logic [Log2nWidth-1:0] Log2nHighest = Log2nWidth'(LOG2N_MAX);
  localparam logic [CeWidth-1:0] CeHighest = CeWidth'(CeMax);

  logic           [     ApbDataWidth-1:0] wdata;
  logic                                   strobe_full;
  logic                                   access_write_unused;

  // Registers
  logic           [      OffsetWidth-1:0] adjust_q;
  ctl_tseq_data_t                         data_q;
  logic           [     ApbDataWidth-1:0] data_word;
  logic           [     ApbDataWidth-1:0] data_new;
  logic                                   data_in_range;

  // Start
  logic           [                  2:0] first_field;
  logic           [                  2:0] last_field;
  ctl_tseq_step_e                         start_first;
  ctl_tseq_step_e                         start_last;
  logic                                   average_in_range;
  logic                                   reference_in_range;
  logic                                   data_in_range_steps;
  logic                                   start_blocked;
  logic                                   start_accept;

  // Status and events
  logic                                   tseq_done;
  logic                                   tseq_failed;
  ctl_tseq_step_e                         tseq_step;
  logic           [TseqRestartsWidth-1:0] tseq_restarts;
  logic           [     ApbDataWidth-1:0] status_word;
  logic           [        TseqSteps-1:0] step_done_event;
  logic           [        TseqSteps-1:0] step_failed_event;
  logic           [     TseqIrqWidth-1:0] irq_event;
  logic           [     TseqIrqWidth-1:0] irq_status;
  logic           [     TseqIrqWidth-1:0] irq_enable;

  assign access_write_unused = apb_reg_access.write;
  assign wdata = apb_reg_access.wdata;
  assign strobe_full = &apb_reg_access.strb;

  // Data mode after the byte strobes
  assign data_word = (ApbDataWidth'(data_q.adapt) << TseqDataAdaptBit) |
      (ApbDataWidth'(data_q.swap) << TseqDataSwapBit) |
      (ApbDataWidth'(data_q.ce) << FrameCeLow) | (ApbDataWidth'(data_q.log2n) << FrameLog2nLow);
  assign data_new = strobe_merge(data_word, wdata, apb_reg_access.strb);
  assign data_in_range = (Log2nWidth'(data_new >> FrameLog2nLow) >= Log2nLowest) &&
      (Log2nWidth'(data_new >> FrameLog2nLow) <= Log2nHighest) &&
      (CeWidth'(data_new >> FrameCeLow) <= CeHighest);

  // Step range, zero fields take the defaults
  assign first_field = wdata[TseqCmdFirstLow+:3];
  assign last_field = wdata[TseqCmdLastLow+:3];
  assign start_first = (first_field == '0) ? TSEQ_LOCK : ctl_tseq_step_e'(first_field);
  assign start_last = (last_field == '0) ? TSEQ_SWITCH : ctl_tseq_step_e'(last_field);

  assign average_in_range = (start_first <= TSEQ_AVERAGE) && (start_last >= TSEQ_AVERAGE);
  assign reference_in_range = (start_first <= TSEQ_REFERENCE) && (start_last >= TSEQ_REFERENCE);
  assign data_in_range_steps = (start_last == TSEQ_DATA);

  assign start_blocked = tseq_busy || slv_busy || bank_pending || offset_pending || cor_busy ||
      !line_enable || (start_first > start_last) ||
      (average_in_range && (train_busy || epower_busy)) ||
      (reference_in_range && (ref_pending ||
                              ((start_first == TSEQ_REFERENCE) && !train_averaged))) ||
      ((start_last >= TSEQ_AVERAGE) && frame_pending) ||
      (data_in_range_steps && ((data_q.swap && load_armed) ||
                               ((data_q.log2n == frame_log2n) && (data_q.ce == frame_ce))));

  // Refusals
  always_comb begin
    seq_refused = 1'b0;
    if (write_request) begin
      unique case (apb_reg_access.reg_offset)
        RegTseqCfg: seq_refused = tseq_busy || slv_busy;
        RegTseqData: seq_refused = tseq_busy || !data_in_range;
        RegTseqCmd: seq_refused = !strobe_full || (wdata[TseqCmdStartBit] && start_blocked);
        RegTseqStatus: seq_refused = 1'b1;
        default: seq_refused = 1'b0;
      endcase
    end
  end

  assign start_accept = write_accept && (apb_reg_access.reg_offset == RegTseqCmd) &&
      wdata[TseqCmdStartBit];

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust_q <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegTseqCfg)) begin
      adjust_q <= OffsetWidth'(strobe_merge(ApbDataWidth'(adjust_q), wdata, apb_reg_access.strb));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q.log2n <= Log2nHighest;
      data_q.ce    <= '0;
      data_q.swap  <= 1'b0;
      data_q.adapt <= 1'b0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegTseqData)) begin
      data_q.log2n <= Log2nWidth'(data_new >> FrameLog2nLow);
      data_q.ce    <= CeWidth'(data_new >> FrameCeLow);
      data_q.swap  <= data_new[TseqDataSwapBit];
      data_q.adapt <= data_new[TseqDataAdaptBit];
    end
  end

  // Sequencer
  gmb_ctl_tseq u_tseq (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start_accept),
      .start_first      (start_first),
      .start_last       (start_last),
      .cancel           (soft_reset_accept),
      .disable_now      (disable_accept),
      .adjust           (adjust_q),
      .data_mode        (data_q),
      .slv_delay        (slv_delay),
      .line_epoch       (line_epoch),
      .line_seq         (line_seq),
      .line_locked      (line_locked),
      .cor_ctl_done     (cor_ctl_done),
      .cor_ctl_saturated(cor_ctl_saturated),
      .job_end          (job_end),
      .job_ok           (job_ok),
      .bank_pending     (bank_pending),
      .offset_pending   (offset_pending),
      .train_averaged   (train_averaged),
      .train_done       (train_done),
      .frame_applied    (frame_applied),
      .load_swapped     (load_swapped),
      .tseq_cmd         (tseq_cmd),
      .tseq_busy        (tseq_busy),
      .tseq_late        (tseq_late),
      .tseq_done        (tseq_done),
      .tseq_failed      (tseq_failed),
      .tseq_step        (tseq_step),
      .tseq_restarts    (tseq_restarts),
      .tseq_done_event  (tseq_done_event),
      .tseq_failed_event(tseq_failed_event),
      .step_done_event  (step_done_event),
      .step_failed_event(step_failed_event)
  );

  // Per-step events
  assign irq_event = {step_failed_event, 1'b0, step_done_event};

  gmb_ctl_irq #(
      .WIDTH(TseqIrqWidth),
      .USED (TseqIrqUsed)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .irq_event   (irq_event),
      .status_write(write_accept && (apb_reg_access.reg_offset == RegTseqIrqStatus)),
      .enable_write(write_accept && (apb_reg_access.reg_offset == RegTseqIrqEnable)),
      .wdata       (wdata),
      .strb        (apb_reg_access.strb),
      .status      (irq_status),
      .enable      (irq_enable),
      .pending     (seq_irq_pending)
  );

  assign data_mode = data_q;

  // Read data
  always_comb begin
    status_word                                           = '0;
    status_word[TseqStatusBusyBit]                        = tseq_busy;
    status_word[TseqStatusDoneBit]                        = tseq_done;
    status_word[TseqStatusFailedBit]                      = tseq_failed;
    status_word[TseqStatusStepLow+:$bits(tseq_step)]      = tseq_step;
    status_word[TseqStatusRestartsLow+:TseqRestartsWidth] = tseq_restarts;
  end

  always_comb begin
    unique case (apb_reg_access.reg_offset)
      RegTseqCfg: seq_rdata = ApbDataWidth'(adjust_q);
      RegTseqStatus: seq_rdata = status_word;
      RegTseqData: seq_rdata = data_word;
      RegTseqIrqStatus: seq_rdata = ApbDataWidth'(irq_status);
      RegTseqIrqEnable: seq_rdata = ApbDataWidth'(irq_enable);
      default: seq_rdata = '0;
    endcase
  end

endmodule
