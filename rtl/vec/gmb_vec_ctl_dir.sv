// Register file of one direction
//
// It holds the configuration that the sets capture, the live registers, the
// pilot sequences, the staged sync reference and the per-line counters, and
// it turns CTRL writes into flush and clear pulses. Commands leave one cycle
// after their write. A pending flag keeps STATUS and the refusals busy from
// the write until the buffer or the store shows its own busy bit or done.

module gmb_vec_ctl_dir
  import gmb_vec_pkg::*;
  import gmb_vec_ctl_pkg::*;
#(
    parameter bit UPSTREAM = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  gmb_vec_ctl_access_t apb_access,
    input  logic                apb_dir_valid,
    output gmb_vec_ctl_rsp_t    dir_apb_rsp,

    output gmb_vec_cfg_t   ctl_cfg,
    output gmb_vec_live_t  ctl_live,
    output gmb_vec_pilot_t ctl_pilot,

    output logic                ctl_flush,
    input  logic                buf_ctl_flush_busy,
    input  logic                buf_ctl_flush_done,
    input  gmb_vec_buf_events_t buf_ctl_events,
    input  gmb_vec_mask_t       mat_ctl_sat,
    input  gmb_vec_mask_t       upd_ctl_drop,
    input  logic                upd_ctl_busy,

    output logic              ctl_sync_commit,
    output gmb_vec_sync_ref_t ctl_sync_ref,
    input  gmb_vec_sync_ref_t mat_ctl_sync_ref,

    output logic                                   ctl_pat_req_valid,
    input  logic                                   pat_ctl_req_ready,
    output gmb_vec_pat_req_t                       ctl_pat_req,
    input  logic                                   pat_ctl_rsp_valid,
    input  logic             [VecPatternWidth-1:0] pat_ctl_rsp_data,

    output logic                                ctl_coef_req_valid,
    input  logic                                coef_ctl_req_ready,
    output gmb_vec_coef_req_t                   ctl_coef_req,
    input  logic                                coef_ctl_rsp_valid,
    input  logic              [VecRowWidth-1:0] coef_ctl_rsp_row,
    output logic                                ctl_clear_valid,
    output gmb_vec_clear_t                      ctl_clear,
    input  gmb_vec_mask_t                       coef_ctl_clear_busy,
    input  logic                                coef_ctl_clear_done,

    output gmb_vec_ctl_line_events_t dir_irq_events,
    output logic                     dir_irq_vec_refused
);

  localparam int unsigned LineCounterGroups = 5;
  localparam int unsigned GroupMissingIndex = 0;
  localparam int unsigned GroupLateIndex = 1;
  localparam int unsigned GroupSizeIndex = 2;
  localparam int unsigned GroupSatIndex = 3;
  localparam int unsigned GroupErrDropIndex = 4;
  localparam int unsigned CtrlFlushBit = 0;
  localparam int unsigned CtrlClearAllBit = 1;
  localparam int unsigned CtrlClearLineLow = 4;
  localparam int unsigned StatusFlushBit = 0;
  localparam int unsigned StatusClearBit = 1;
  localparam int unsigned StatusClearLineLow = 4;
  localparam int unsigned StatusUpdateBit = 8;
  localparam int unsigned BandHiLow = 16;
  localparam int unsigned DstepLow = 8;

  // Registers
  gmb_vec_mask_t vec_mask_q;
  gmb_vec_mask_t adapt_mask_q;
  logic [VecLog2nWidth-1:0] log2n_q;
  logic [VecToneWidth-1:0] band_lo_q;
  logic [VecToneWidth-1:0] band_hi_q;
  logic [VecLines-1:0][VecStepWidth-1:0] step_q;
  logic [VecLines-1:0][VecStepWidth-1:0] dstep_q;
  logic [VecDecimWidth-1:0] decim_q;
  logic [VecLines-1:0][VecSeqWidth-1:0] set_offset_q;
  logic [VecTimeoutWidth-1:0] set_timeout_q;
  logic [VecPeriodWidth-1:0] sync_period_q;
  logic [VecPilotLog2Width-1:0] pilot_log2_q;
  logic [VecScaleWidth-1:0] sync_scale;
  logic [VecErrAgeWidth-1:0] err_age;
  gmb_vec_pilot_t pilot_q;
  logic [VecSeqWidth-1:0] staged_index_q;
  logic [VecPeriodWidth-1:0] staged_phase_q;
  gmb_vec_sync_ref_t sync_ref_q;
  logic sync_commit_q;

  // Commands
  logic flush_q;
  logic flush_pending_q;
  logic clear_valid_q;
  gmb_vec_clear_t clear_q;
  gmb_vec_mask_t clear_pending_q;
  gmb_vec_mask_t clear_busy_lines;
  logic flush_busy;

  // Access decode
  logic window_select;
  logic mapped;
  logic writable;
  logic readable;
  logic value_error;
  logic refused;
  logic access_error;
  logic write_accept;
  logic vec_refused;
  logic [VecApbDataWidth-1:0] rdata;
  logic [VecApbDataWidth-1:0] wdata;
  logic [GroupWidth-1:0] group;
  logic [VecLineWidth-1:0] group_line;
  logic [VecLineWidth-1:0] pilot_line;
  logic [PilotWordWidth-1:0] pilot_word;
  logic pilot_select;
  gmb_vec_ctl_rsp_t window_rsp;
  logic command_clear;
  gmb_vec_mask_t command_lines;

  // Counters
  logic [LineCounterGroups-1:0][VecLines-1:0] line_counter_event;
  logic [LineCounterGroups-1:0][VecLines-1:0] line_counter_clear;
  logic [LineCounterGroups-1:0][VecLines-1:0][VecCounterWidth-1:0] line_counter_value;
  logic [VecCounterWidth-1:0] flush_drop_count;
  logic flush_drop_clear;

  assign wdata = apb_access.wdata;
  assign group = apb_access.offset[BlockOffsetWidth-1:GroupLow];
  assign group_line = apb_access.offset[GroupLow-1:2];
  assign pilot_select = apb_access.offset[BlockOffsetWidth-1:PilotSelectLow] == PilotSelect;
  assign pilot_line = apb_access.offset[PilotLineLow+:VecLineWidth];
  assign pilot_word = apb_access.offset[PilotWordLow+:PilotWordWidth];
  assign window_select = apb_access.offset >= RegCoefAddr && apb_access.offset <= RegPatternData;

  assign clear_busy_lines = coef_ctl_clear_busy | clear_pending_q;
  assign flush_busy = buf_ctl_flush_busy || flush_pending_q;
  assign command_clear = wdata[CtrlClearAllBit] || |wdata[CtrlClearLineLow+:VecLines];
  assign command_lines = wdata[CtrlClearAllBit] ? '1 : wdata[CtrlClearLineLow+:VecLines];

  // Register decode
  always_comb begin
    mapped      = 1'b1;
    writable    = 1'b1;
    readable    = 1'b1;
    value_error = 1'b0;
    refused     = 1'b0;
    rdata       = '0;
    if (pilot_select) begin
      rdata = pilot_q[pilot_line][pilot_word*VecApbDataWidth+:VecApbDataWidth];
    end else begin
      unique case (group)
        GroupSetOffset: rdata[VecSeqWidth-1:0] = set_offset_q[group_line];
        GroupStep: begin
          rdata[VecStepWidth-1:0] = step_q[group_line];
          rdata[DstepLow+:VecStepWidth] = dstep_q[group_line];
        end
        GroupMissing:
        rdata[VecCounterWidth-1:0] = line_counter_value[GroupMissingIndex][group_line];
        GroupLate: rdata[VecCounterWidth-1:0] = line_counter_value[GroupLateIndex][group_line];
        GroupSize: rdata[VecCounterWidth-1:0] = line_counter_value[GroupSizeIndex][group_line];
        GroupSat: rdata[VecCounterWidth-1:0] = line_counter_value[GroupSatIndex][group_line];
        GroupErrDrop: begin
          mapped = !UPSTREAM;
          rdata[VecCounterWidth-1:0] = line_counter_value[GroupErrDropIndex][group_line];
        end
        default: begin
          unique case (apb_access.offset)
            RegCtrl: begin
              readable = 1'b0;
              refused  = command_clear && |clear_busy_lines;
            end
            RegStatus: begin
              writable = 1'b0;
              rdata[StatusFlushBit] = flush_busy;
              rdata[StatusClearBit] = |clear_busy_lines;
              rdata[StatusClearLineLow+:VecLines] = clear_busy_lines;
              rdata[StatusUpdateBit] = upd_ctl_busy;
            end
            RegVecMask: begin
              rdata[VecLines-1:0] = vec_mask_q;
              refused = |(wdata[VecLines-1:0] & ~vec_mask_q & clear_busy_lines);
            end
            RegAdaptMask: rdata[VecLines-1:0] = adapt_mask_q;
            RegLog2n: begin
              rdata[VecLog2nWidth-1:0] = log2n_q;
              value_error = wdata[VecLog2nWidth-1:0] < VecLog2nWidth'(VecLog2nMin) ||
                  wdata[VecLog2nWidth-1:0] > VecLog2nWidth'(VecLog2nMax);
            end
            RegBand: begin
              rdata[VecToneWidth-1:0] = band_lo_q;
              rdata[BandHiLow+:VecToneWidth] = band_hi_q;
              value_error = wdata[VecToneWidth-1:0] > wdata[BandHiLow+:VecToneWidth];
            end
            RegSetTimeout: rdata[VecTimeoutWidth-1:0] = set_timeout_q;
            RegSyncPeriod: rdata[VecPeriodWidth-1:0] = sync_period_q;
            RegSyncIndex: rdata[VecSeqWidth-1:0] = mat_ctl_sync_ref.index;
            RegSyncPhase: rdata[VecPeriodWidth-1:0] = mat_ctl_sync_ref.phase;
            RegSyncCount: begin
              rdata[VecSeqWidth-1:0] = mat_ctl_sync_ref.count;
              value_error = staged_phase_q >= sync_period_q;
            end
            RegPilotLog2: begin
              rdata[VecPilotLog2Width-1:0] = pilot_log2_q;
              value_error = wdata[VecPilotLog2Width-1:0] > PilotLog2Max;
            end
            RegSyncScale: begin
              mapped = !UPSTREAM;
              rdata[VecScaleWidth-1:0] = sync_scale;
            end
            RegDecim: rdata[VecDecimWidth-1:0] = decim_q;
            RegErrAge: begin
              mapped = !UPSTREAM;
              rdata[VecErrAgeWidth-1:0] = err_age;
            end
            RegFlushDrop: rdata[VecCounterWidth-1:0] = flush_drop_count;
            default: mapped = 1'b0;
          endcase
        end
      endcase
    end
  end

  always_comb begin
    access_error = 1'b0;
    if (!mapped) begin
      access_error = 1'b1;
    end else if (apb_access.write) begin
      access_error = !apb_access.strb_full || !writable || value_error || refused;
    end else begin
      access_error = !readable;
    end
  end

  assign write_accept = apb_dir_valid && !window_select && apb_access.write && !access_error;

  // A VEC_MASK write refused for a busy clear is reported as well
  assign vec_refused = apb_dir_valid && apb_access.write && apb_access.strb_full &&
      apb_access.offset == RegVecMask && refused;

  always_comb begin
    if (window_select) begin
      dir_apb_rsp = window_rsp;
    end else begin
      dir_apb_rsp.ready = 1'b1;
      dir_apb_rsp.error = access_error;
      dir_apb_rsp.rdata = rdata;
    end
  end

  // Configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_mask_q    <= '0;
      adapt_mask_q  <= '0;
      log2n_q       <= Log2nReset;
      band_lo_q     <= '0;
      band_hi_q     <= BandHiReset;
      decim_q       <= '0;
      set_timeout_q <= '0;
      sync_period_q <= VecPeriodWidth'(VecPeriodReset);
      pilot_log2_q  <= '0;
    end else if (write_accept) begin
      unique case (apb_access.offset)
        RegVecMask:    vec_mask_q <= wdata[VecLines-1:0];
        RegAdaptMask:  adapt_mask_q <= wdata[VecLines-1:0];
        RegLog2n:      log2n_q <= wdata[VecLog2nWidth-1:0];
        RegBand: begin
          band_lo_q <= wdata[VecToneWidth-1:0];
          band_hi_q <= wdata[BandHiLow+:VecToneWidth];
        end
        RegDecim:      decim_q <= wdata[VecDecimWidth-1:0];
        RegSetTimeout: set_timeout_q <= wdata[VecTimeoutWidth-1:0];
        RegSyncPeriod: sync_period_q <= wdata[VecPeriodWidth-1:0];
        RegPilotLog2:  pilot_log2_q <= wdata[VecPilotLog2Width-1:0];
        default:       ;
      endcase
    end
  end

  for (genvar line = 0; line < VecLines; line++) begin : g_line_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_offset_q[line] <= '0;
      end else if (write_accept && !pilot_select && group == GroupSetOffset &&
                   group_line == VecLineWidth'(line)) begin
        set_offset_q[line] <= wdata[VecSeqWidth-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_q[line]  <= StepReset;
        dstep_q[line] <= DstepReset;
      end else if (write_accept && !pilot_select && group == GroupStep &&
                   group_line == VecLineWidth'(line)) begin
        step_q[line]  <= wdata[VecStepWidth-1:0];
        dstep_q[line] <= wdata[DstepLow+:VecStepWidth];
      end
    end

    for (genvar word = 0; word < PilotWords; word++) begin : g_pilot_word
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pilot_q[line][word*VecApbDataWidth+:VecApbDataWidth] <= '0;
        end else if (write_accept && pilot_select && pilot_line == VecLineWidth'(line) &&
                     pilot_word == PilotWordWidth'(word)) begin
          pilot_q[line][word*VecApbDataWidth+:VecApbDataWidth] <= wdata;
        end
      end
    end
  end

  // Downstream-only registers
  if (UPSTREAM) begin : g_us_live
    assign sync_scale = '0;
    assign err_age    = ErrAgeReset;
  end else begin : g_ds_live
    logic [ VecScaleWidth-1:0] sync_scale_q;
    logic [VecErrAgeWidth-1:0] err_age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sync_scale_q <= '0;
        err_age_q    <= ErrAgeReset;
      end else if (write_accept && apb_access.offset == RegSyncScale) begin
        sync_scale_q <= wdata[VecScaleWidth-1:0];
      end else if (write_accept && apb_access.offset == RegErrAge) begin
        err_age_q <= wdata[VecErrAgeWidth-1:0];
      end
    end

    assign sync_scale = sync_scale_q;
    assign err_age    = err_age_q;
  end

  assign ctl_cfg.vec_mask     = vec_mask_q;
  assign ctl_cfg.adapt_mask   = adapt_mask_q;
  assign ctl_cfg.log2n        = log2n_q;
  assign ctl_cfg.band_lo      = band_lo_q;
  assign ctl_cfg.band_hi      = band_hi_q;
  assign ctl_cfg.step         = step_q;
  assign ctl_cfg.dstep        = dstep_q;
  assign ctl_cfg.decim        = decim_q;

  assign ctl_live.set_offset  = set_offset_q;
  assign ctl_live.set_timeout = set_timeout_q;
  assign ctl_live.sync_period = sync_period_q;
  assign ctl_live.pilot_log2  = pilot_log2_q;
  assign ctl_live.sync_scale  = sync_scale;
  assign ctl_live.err_age     = err_age;

  assign ctl_pilot            = pilot_q;

  // Sync reference staging
  // SYNC_COUNT carries the staged index and phase to the matrix in one
  // pulse, the cycle after its write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_index_q <= '0;
      staged_phase_q <= '0;
    end else if (write_accept && apb_access.offset == RegSyncIndex) begin
      staged_index_q <= wdata[VecSeqWidth-1:0];
    end else if (write_accept && apb_access.offset == RegSyncPhase) begin
      staged_phase_q <= wdata[VecPeriodWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_commit_q <= 1'b0;
    end else begin
      sync_commit_q <= write_accept && apb_access.offset == RegSyncCount;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_ref_q <= '0;
    end else if (write_accept && apb_access.offset == RegSyncCount) begin
      sync_ref_q.index <= staged_index_q;
      sync_ref_q.phase <= staged_phase_q;
      sync_ref_q.count <= wdata[VecSeqWidth-1:0];
    end
  end

  assign ctl_sync_commit = sync_commit_q;
  assign ctl_sync_ref    = sync_ref_q;

  // Flush and clear commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      clear_valid_q <= 1'b0;
    end else begin
      flush_q       <= write_accept && apb_access.offset == RegCtrl && wdata[CtrlFlushBit];
      clear_valid_q <= write_accept && apb_access.offset == RegCtrl && command_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
    end else if (write_accept && apb_access.offset == RegCtrl && command_clear) begin
      clear_q.all   <= wdata[CtrlClearAllBit];
      clear_q.lines <= wdata[CtrlClearLineLow+:VecLines];
    end
  end

  // Pending flags
  // A pending flag drops on the far side's busy in a cycle after the pulse,
  // or on its done in any cycle but the write's. A pulse that meets the
  // buffer's drop is ignored there and no busy follows, so the done of that
  // cycle must clear the flag as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
    end else if (write_accept && apb_access.offset == RegCtrl && wdata[CtrlFlushBit]) begin
      flush_pending_q <= 1'b1;
    end else if (buf_ctl_flush_done || (!flush_q && buf_ctl_flush_busy)) begin
      flush_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= '0;
    end else if (write_accept && apb_access.offset == RegCtrl && command_clear) begin
      clear_pending_q <= command_lines;
    end else if (coef_ctl_clear_done || (!clear_valid_q && |coef_ctl_clear_busy)) begin
      clear_pending_q <= '0;
    end
  end

  assign ctl_flush                             = flush_q;
  assign ctl_clear_valid                       = clear_valid_q;
  assign ctl_clear                             = clear_q;

  // Line counters
  assign line_counter_event[GroupMissingIndex] = buf_ctl_events.missing;
  assign line_counter_event[GroupLateIndex]    = buf_ctl_events.late;
  assign line_counter_event[GroupSizeIndex]    = buf_ctl_events.size;
  assign line_counter_event[GroupSatIndex]     = mat_ctl_sat;
  assign line_counter_event[GroupErrDropIndex] = upd_ctl_drop;

  for (genvar index = 0; index < LineCounterGroups; index++) begin : g_counter_group
    for (genvar line = 0; line < VecLines; line++) begin : g_counter_line
      localparam logic [GroupWidth-1:0] CounterGroup = GroupMissing + GroupWidth'(index);

      assign line_counter_clear[index][line] = write_accept && !pilot_select &&
          group == CounterGroup && group_line == VecLineWidth'(line);

      if (UPSTREAM && index == GroupErrDropIndex) begin : g_absent
        logic counter_unused;
        assign counter_unused = line_counter_event[index][line] ^ line_counter_clear[index][line];
        assign line_counter_value[index][line] = '0;
      end else begin : g_counter
        gmb_vec_ctl_counter #(
            .WIDTH     (VecCounterWidth),
            .STEP_WIDTH(1)
        ) u_counter (
            .clk      (clk),
            .rst_n    (rst_n),
            .increment(line_counter_event[index][line]),
            .clear    (line_counter_clear[index][line]),
            .count    (line_counter_value[index][line])
        );
      end
    end
  end

  assign flush_drop_clear = write_accept && apb_access.offset == RegFlushDrop;

  gmb_vec_ctl_counter #(
      .WIDTH     (VecCounterWidth),
      .STEP_WIDTH(1)
  ) u_flush_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(buf_ctl_events.flush_drop),
      .clear    (flush_drop_clear),
      .count    (flush_drop_count)
  );

  // Interrupt events
  assign dir_irq_events.missing = buf_ctl_events.missing;
  assign dir_irq_events.late    = buf_ctl_events.late;
  assign dir_irq_events.size    = buf_ctl_events.size;
  assign dir_irq_events.sat     = mat_ctl_sat;
  assign dir_irq_vec_refused    = vec_refused;

  // Windows
  gmb_vec_ctl_window u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_access        (apb_access),
      .apb_window_valid  (apb_dir_valid && window_select),
      .window_apb_rsp    (window_rsp),
      .ctl_pat_req_valid (ctl_pat_req_valid),
      .pat_ctl_req_ready (pat_ctl_req_ready),
      .ctl_pat_req       (ctl_pat_req),
      .pat_ctl_rsp_valid (pat_ctl_rsp_valid),
      .pat_ctl_rsp_data  (pat_ctl_rsp_data),
      .ctl_coef_req_valid(ctl_coef_req_valid),
      .coef_ctl_req_ready(coef_ctl_req_ready),
      .ctl_coef_req      (ctl_coef_req),
      .coef_ctl_rsp_valid(coef_ctl_rsp_valid),
      .coef_ctl_rsp_row  (coef_ctl_rsp_row)
  );

endmodule
