// Loop filter of the pilot tracker, one sequencer for all lines
//
// At the end of every measured symbol the sequencer takes the symbol's record
// and its four bins, copies the line's loop state into working registers, and
// steps through phase, prediction, reference, error, integrator, word, gear,
// lock and request, one multiply at a time. It then writes the state back in
// one cycle. Restarts from the tags come in the same queue and apply after the
// symbol before them. A pilot write or a stop applies at once and drops the
// symbol in work.

module gmb_trk_loop
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter  int unsigned NUM_LINES      = 1,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic          [NUM_LINES-1:0]                loop_enable,
    input trk_line_cfg_t [NUM_LINES-1:0]                loop_cfg,
    input trk_coef_t     [NUM_LINES-1:0][PilotsMax-1:0] coef,
    input logic          [NUM_LINES-1:0]                pilot_write,

    input logic                             start_valid,
    input logic        [LineIndexWidth-1:0] start_line,
    input logic        [      SeqWidth-1:0] start_seq,
    input logic signed [               1:0] start_move,
    input logic                             start_clear,
    input logic                             start_refused,

    input  logic         end_valid,
    input  trk_sym_end_t end_record,
    input  logic         bins_valid,
    input  trk_bins_t    sym_bins,
    output logic         end_ready,
    output logic         bins_ready,

    output logic           [NUM_LINES-1:0] loop_active,
    output logic           [NUM_LINES-1:0] loop_running,
    output logic           [NUM_LINES-1:0] loop_slip_pending,
    output logic           [NUM_LINES-1:0] loop_stuff_pending,
    output trk_line_stat_t [NUM_LINES-1:0] loop_stat,

    output logic [NUM_LINES-1:0]                 trk_ctl_slip,
    output logic [NUM_LINES-1:0]                 trk_ctl_stuff,
    output logic [NUM_LINES-1:0][SlopeWidth-1:0] trk_ctl_slope,
    output logic [NUM_LINES-1:0][ VcxoWidth-1:0] trk_ctl_vcxo_word,
    output logic [NUM_LINES-1:0]                 trk_ctl_vcxo_update,
    output logic [NUM_LINES-1:0]                 trk_ctl_lock,
    output logic [NUM_LINES-1:0]                 trk_ctl_lock_lost
);

  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned MulAWidth = RecipWidth + 1;
  localparam int unsigned MulBWidth = TimingWidth;
  localparam int unsigned MulResultWidth = 64;
  localparam int unsigned MulShiftWidth = 6;
  localparam int unsigned WordSumWidth = FreqWidth - WordShift + 2;
  localparam int unsigned SlopeSumWidth = TimingWidth + 2;

  localparam timing_t TimingLimit = timing_t'(1) <<< TimingLimitLog2;
  localparam timing_t PiLimit = timing_t'(1) <<< PiClampLog2;
  localparam timing_t OneSample = timing_t'(1) <<< SampleShift;
  localparam timing_t RequestLimit = (timing_t'(1) <<< PiClampLog2) + (timing_t'(1) <<< 16);

  // A request from the update of symbol q applies at the period start of q + 2
  localparam logic [SeqWidth-1:0] RequestApplyDistance = 2;

  typedef logic signed [FreqWidth-1:0] freq_t;
  typedef logic signed [VcxoWidth-1:0] word_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [CaptureSumWidth-1:0] capture_sum_t;
  typedef logic signed [MulResultWidth-1:0] mul_result_t;

  typedef enum logic [4:0] {
    SqIdle,
    SqPhase,
    SqPhaseWait,
    SqPredict,
    SqPhaseOfTiming,
    SqPhaseOfTimingWait,
    SqReference,
    SqResidual,
    SqError,
    SqErrorWait,
    SqMix,
    SqMixWait,
    SqTiming,
    SqClip,
    SqIntegrate,
    SqIntegrateWait,
    SqProportional,
    SqProportionalWait,
    SqWord,
    SqGear,
    SqLock,
    SqAverage,
    SqAverageApply,
    SqRequest,
    SqWrite
  } seq_state_e;

  // Loop state of one line
  typedef struct packed {
    trk_gear_e                                 gear;
    timing_t                                   timing;
    freq_t                                     freq;
    word_t                                     word;
    phase_t [PilotsMax-1:0]                    ref_phase;
    logic [PilotsMax-1:0]                      ref_valid;
    logic [PilotsMax-1:0][CaptureSumWidth-1:0] capture_sum;
    logic [GearLenWidth-1:0]                   count;
    logic [LockCountWidth-1:0]                 lock_run;
    logic                                      locked;
    logic                                      averaged;
    logic [SymbolsWidth-1:0]                   symbols;
    logic [Log2nWidth-1:0]                     log2n;
    logic [SeqWidth-1:0]                       timing_seq;
    phase_t [PilotsMax-1:0]                    phase;
    logic [PilotsMax-1:0][ErrorWidth-1:0]      error;
    trk_bins_t                                 sym_bins;
  } line_state_t;

  line_state_t                          line_q               [NUM_LINES];
  logic           [      NUM_LINES-1:0] active_q;
  logic           [      NUM_LINES-1:0] slip_pending_q;
  logic           [      NUM_LINES-1:0] stuff_pending_q;
  logic           [      NUM_LINES-1:0] stuff_held_q;
  logic           [       SeqWidth-1:0] request_seq_q        [NUM_LINES];
  logic                                 request_over;
  logic           [      NUM_LINES-1:0] abort_q;
  logic           [      NUM_LINES-1:0] restart;
  logic           [      NUM_LINES-1:0] restart_now;
  logic           [      NUM_LINES-1:0] restart_queued;
  logic                                 record_take;
  logic                                 record_work;
  logic           [       SeqWidth-1:0] period_seq_q         [NUM_LINES];
  logic signed    [                1:0] period_move_q        [NUM_LINES];
  logic signed    [  SlopeSumWidth-1:0] slope_ahead_q        [NUM_LINES];
  logic           [     Log2nWidth-1:0] slope_log2n_q        [NUM_LINES];
  logic           [      NUM_LINES-1:0] slope_zero_q;

  // Working copy
  seq_state_e                           seq_q;
  logic           [ LineIndexWidth-1:0] work_line_q;
  logic signed    [                1:0] work_move_q;
  logic                                 work_recapture_q;
  logic           [       SeqWidth-1:0] work_seq_q;
  logic                                 work_restart_q;
  logic           [     Log2nWidth-1:0] work_log2n_q;
  logic                                 work_slip_pending_q;
  logic                                 work_stuff_pending_q;
  trk_loop_gain_t                       work_cfg;
  logic           [PilotIndexWidth-1:0] work_pilot_index;
  line_state_t                          work_q;
  logic           [      PilotsMax-1:0] work_take_q;
  logic                                 work_start_q;
  logic                                 work_pilot_q;
  phase_t         [      PilotsMax-1:0] work_predicted_q;
  phase_t         [      PilotsMax-1:0] work_residual_q;
  error_t                               work_error_q;
  timing_t                              work_timing_pred_q;
  timing_t                              work_clip_q;
  logic signed    [   WordSumWidth-1:0] work_prop_q;
  logic                                 work_slip_q;
  logic                                 work_stuff_q;
  logic                                 work_release_q;
  logic                                 work_lock_q;
  logic                                 work_lock_lost_q;
  timing_t                              work_request_offset;
  logic                                 work_capture_done_q;
  phase_t         [      PilotsMax-1:0] work_average_q;

  // Shared units
  logic                                 phase_start;
  logic                                 phase_done;
  phase_t                               phase_value;
  logic                                 mul_start;
  logic signed    [      MulAWidth-1:0] mul_a;
  logic signed    [      MulBWidth-1:0] mul_b;
  logic           [  MulShiftWidth-1:0] mul_shift;
  logic                                 mul_done;
  mul_result_t                          mul_result;

  function automatic timing_t clamp_timing(input logic signed [TimingWidth+1:0] value,
                                           input timing_t limit);
    if (value > $signed({{2{limit[TimingWidth-1]}}, limit})) begin
      return limit;
    end
    if (value < -$signed({{2{limit[TimingWidth-1]}}, limit})) begin
      return -limit;
    end
    return timing_t'(value);
  endfunction

  function automatic timing_t clamp_wide(input mul_result_t value, input timing_t limit);
    if (value > mul_result_t'(limit)) begin
      return limit;
    end
    if (value < -mul_result_t'(limit)) begin
      return -limit;
    end
    return timing_t'(value);
  endfunction

  function automatic freq_t sat_freq(input logic signed [MulResultWidth:0] value);
    localparam logic signed [MulResultWidth:0] Top = (MulResultWidth + 1)'({
      1'b0, {(FreqWidth - 1) {1'b1}}
    });
    if (value > Top) begin
      return {1'b0, {(FreqWidth - 1) {1'b1}}};
    end
    if (value < -Top - 1) begin
      return {1'b1, {(FreqWidth - 1) {1'b0}}};
    end
    return freq_t'(value);
  endfunction

  function automatic word_t sat_word(input logic signed [WordSumWidth-1:0] value);
    if (value > WordSumWidth'(signed'({1'b0, {(VcxoWidth - 1) {1'b1}}}))) begin
      return {1'b0, {(VcxoWidth - 1) {1'b1}}};
    end
    if (value < WordSumWidth'(signed'({1'b1, {(VcxoWidth - 1) {1'b0}}}))) begin
      return {1'b1, {(VcxoWidth - 1) {1'b0}}};
    end
    return word_t'(value);
  endfunction

  function automatic logic [31:0] magnitude(input timing_t value);
    return value[TimingWidth-1] ? 32'(-value) : 32'(value);
  endfunction

  assign work_cfg = loop_cfg[work_line_q&LineMask].gain;
  assign work_pilot_index = loop_cfg[work_line_q&LineMask].pilot[work_pilot_q].index;

  gmb_trk_phase u_phase (
      .clk   (clk),
      .rst_n (rst_n),
      .start (phase_start),
      .bin_re(work_q.sym_bins.re[work_pilot_q]),
      .bin_im(work_q.sym_bins.im[work_pilot_q]),
      .done  (phase_done),
      .phase (phase_value)
  );

  gmb_trk_mul #(
      .A_WIDTH     (MulAWidth),
      .B_WIDTH     (MulBWidth),
      .RESULT_WIDTH(MulResultWidth)
  ) u_mul (
      .clk   (clk),
      .rst_n (rst_n),
      .start (mul_start),
      .a     (mul_a),
      .b     (mul_b),
      .shift (mul_shift),
      .done  (mul_done),
      .result(mul_result)
  );

  // Operands of each multiply
  always_comb begin
    mul_start = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    unique case (seq_q)
      SqPhaseOfTiming: begin
        mul_start = work_take_q[work_pilot_q];
        mul_a = MulAWidth'(work_pilot_index) <<< PhaseShiftBase;
        mul_b = MulBWidth'(work_timing_pred_q);
        mul_shift = MulShiftWidth'(work_log2n_q);
      end
      SqError: begin
        mul_start = work_take_q[work_pilot_q];
        mul_a = MulAWidth'(coef[work_line_q&LineMask][work_pilot_q].recip);
        mul_b = MulBWidth'(signed'(work_residual_q[work_pilot_q]));
        mul_shift = MulShiftWidth'(ErrorShiftBase) - MulShiftWidth'(work_log2n_q);
      end
      SqMix: begin
        mul_start = (work_q.gear == GearWide || work_q.gear == GearNarrow) && (&work_take_q);
        mul_a = MulAWidth'(work_cfg.mix);
        mul_b = MulBWidth'(signed'(work_q.error[0])) - MulBWidth'(signed'(work_q.error[1]));
        mul_shift = MulShiftWidth'(MixShift);
      end
      SqIntegrate: begin
        if (work_q.gear == GearAcquire) begin
          mul_start = 1'b1;
          mul_a = MulAWidth'(work_cfg.ka);
          mul_b = MulBWidth'(work_error_q);
          mul_shift = MulShiftWidth'(AcqShift);
        end else if (work_q.gear == GearWide || work_q.gear == GearNarrow) begin
          mul_start = 1'b1;
          mul_a = MulAWidth'((work_q.gear == GearWide) ? work_cfg.ki_wide : work_cfg.ki_narrow);
          mul_b = MulBWidth'(work_clip_q);
          mul_shift = MulShiftWidth'(IntShift);
        end
      end
      SqProportional: begin
        mul_start = (work_q.gear == GearWide || work_q.gear == GearNarrow);
        mul_a = MulAWidth'((work_q.gear == GearWide) ? work_cfg.kp_wide : work_cfg.kp_narrow);
        mul_b = MulBWidth'(work_clip_q);
        mul_shift = MulShiftWidth'(PropShift);
      end
      default: begin
      end
    endcase
  end

  // A pending request counts as already done
  assign work_request_offset = work_slip_pending_q ? OneSample :
      (work_stuff_pending_q ? -OneSample : timing_t'(0));

  assign phase_start = (seq_q == SqPhase) && work_take_q[work_pilot_q];

  // A restart record has no bins, and any other record waits for its own
  assign record_take = (seq_q == SqIdle) && end_valid && (!end_record.ended || bins_valid);
  assign record_work = end_record.ended && end_record.measured &&
      (line_q[LineIndexWidth'(end_record.line)&LineMask].gear != GearIdle);
  assign end_ready = record_take;
  assign bins_ready = record_take && end_record.ended;

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q        <= SqIdle;
      work_line_q  <= '0;
      work_pilot_q <= 1'b0;
    end else begin
      unique case (seq_q)
        SqIdle: begin
          if (record_take) begin
            work_line_q  <= LineIndexWidth'(end_record.line) & LineMask;
            work_pilot_q <= 1'b0;
            if (record_work) begin
              seq_q <= SqPhase;
            end
          end
        end
        SqPhase: begin
          if (work_take_q == '0) begin
            seq_q <= SqIdle;
          end else if (work_take_q[work_pilot_q]) begin
            seq_q <= SqPhaseWait;
          end else if (work_pilot_q) begin
            seq_q <= SqPredict;
          end else begin
            work_pilot_q <= 1'b1;
          end
        end
        SqPhaseWait: begin
          if (phase_done) begin
            if (work_pilot_q) begin
              seq_q <= SqPredict;
            end else begin
              work_pilot_q <= 1'b1;
              seq_q <= SqPhase;
            end
          end
        end
        SqPredict: begin
          work_pilot_q <= 1'b0;
          seq_q <= SqPhaseOfTiming;
        end
        SqPhaseOfTiming: begin
          if (work_take_q[work_pilot_q]) begin
            seq_q <= SqPhaseOfTimingWait;
          end else if (work_pilot_q) begin
            seq_q <= SqReference;
          end else begin
            work_pilot_q <= 1'b1;
          end
        end
        SqPhaseOfTimingWait: begin
          if (mul_done) begin
            if (work_pilot_q) begin
              seq_q <= SqReference;
            end else begin
              work_pilot_q <= 1'b1;
              seq_q <= SqPhaseOfTiming;
            end
          end
        end
        SqReference: seq_q <= SqResidual;
        SqResidual: begin
          work_pilot_q <= 1'b0;
          seq_q <= SqError;
        end
        SqError: begin
          if (work_take_q[work_pilot_q]) begin
            seq_q <= SqErrorWait;
          end else if (work_pilot_q) begin
            seq_q <= SqMix;
          end else begin
            work_pilot_q <= 1'b1;
          end
        end
        SqErrorWait: begin
          if (mul_done) begin
            if (work_pilot_q) begin
              seq_q <= SqMix;
            end else begin
              work_pilot_q <= 1'b1;
              seq_q <= SqError;
            end
          end
        end
        SqMix: seq_q <= mul_start ? SqMixWait : SqTiming;
        SqMixWait: begin
          if (mul_done) begin
            seq_q <= SqTiming;
          end
        end
        SqTiming: seq_q <= SqClip;
        SqClip: seq_q <= SqIntegrate;
        SqIntegrate: seq_q <= (mul_start && !work_start_q) ? SqIntegrateWait : SqProportional;
        SqIntegrateWait: begin
          if (mul_done) begin
            seq_q <= SqProportional;
          end
        end
        SqProportional: seq_q <= mul_start ? SqProportionalWait : SqWord;
        SqProportionalWait: begin
          if (mul_done) begin
            seq_q <= SqWord;
          end
        end
        SqWord: seq_q <= SqGear;
        SqGear: seq_q <= SqLock;
        SqLock: seq_q <= SqAverage;
        SqAverage: seq_q <= SqAverageApply;
        SqAverageApply: seq_q <= SqRequest;
        SqRequest: seq_q <= SqWrite;
        default: seq_q <= SqIdle;
      endcase
    end
  end

  // Working registers
  always_ff @(posedge clk) begin
    unique case (seq_q)
      SqIdle: begin
        if (record_take) begin
          work_move_q <= end_record.move;
          work_recapture_q <= end_record.recapture;
          work_seq_q <= end_record.seq;
          work_restart_q <= end_record.restart;
          work_log2n_q <= end_record.log2n;
          work_slip_pending_q <= end_record.slip_pending;
          work_stuff_pending_q <= end_record.stuff_pending;
          work_q <= line_q[LineIndexWidth'(end_record.line)&LineMask];
          work_q.sym_bins <= sym_bins;
          work_start_q <= (line_q[LineIndexWidth'(end_record.line)&LineMask].gear == GearWait);
          work_take_q      <= end_record.take &
              ((line_q[LineIndexWidth'(end_record.line)&LineMask].gear == GearWait) ? '1 :
                line_q[LineIndexWidth'(end_record.line)&LineMask].ref_valid);
          work_slip_q <= 1'b0;
          work_stuff_q <= 1'b0;
          work_release_q <= 1'b0;
          work_lock_q <= 1'b0;
          work_lock_lost_q <= 1'b0;
          work_prop_q <= '0;
          work_capture_done_q <= 1'b0;
        end
      end

      // Phases, zero for a pilot that takes no part
      SqPhase: begin
        if (!work_take_q[work_pilot_q]) begin
          work_q.phase[work_pilot_q] <= '0;
          work_q.error[work_pilot_q] <= '0;
        end
      end
      SqPhaseWait: begin
        if (phase_done) begin
          work_q.phase[work_pilot_q] <= phase_value;
        end
      end

      // Prediction and its phase per pilot
      SqPredict: begin
        work_timing_pred_q <= work_start_q ? '0 : clamp_timing(
            (TimingWidth + 2)'(work_q.timing) +
                         (TimingWidth + 2)'(work_move_q) * (TimingWidth + 2)'(OneSample),
            {1'b0, {(TimingWidth - 1) {1'b1}}}
        );
      end
      SqPhaseOfTimingWait: begin
        if (mul_done) begin
          work_predicted_q[work_pilot_q] <= phase_t'(mul_result);
        end
      end

      // Reference: at the start, on a bank switch or offset, and on the first
      // capture symbol, so that capture residuals stay far from the phase wrap
      SqReference: begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          if (work_take_q[pilot] && (work_start_q || work_recapture_q ||
                                     ((work_q.gear == GearCapture) && (work_q.count == '0)))) begin
            work_q.ref_phase[pilot] <= work_q.phase[pilot] - work_predicted_q[pilot];
          end
        end
        if (work_start_q) begin
          work_q.ref_valid <= work_take_q;
        end
        if (work_recapture_q && (work_q.gear == GearCapture)) begin
          work_q.capture_sum <= '0;
          work_q.count <= '0;
        end
      end
      SqResidual: begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          work_residual_q[pilot] <= work_q.phase[pilot] - work_q.ref_phase[pilot] -
              work_predicted_q[pilot];
        end
      end

      // Errors in samples
      SqErrorWait: begin
        if (mul_done) begin
          work_q.error[work_pilot_q] <= ErrorWidth'(clamp_wide(mul_result, TimingLimit));
        end
      end
      SqMix: begin
        if (!mul_start) begin
          work_error_q <= work_take_q[0] ? error_t'(work_q.error[0]) : error_t'(work_q.error[1]);
        end
      end
      SqMixWait: begin
        if (mul_done) begin
          work_error_q <= error_t'(work_q.error[1]) + error_t'(mul_result);
        end
      end

      // Timing and its clipped copy for the PI gears
      SqTiming: begin
        if (work_q.gear == GearCapture) begin
          work_q.timing <= clamp_timing((TimingWidth + 2)'(work_timing_pred_q), TimingLimit);
        end else begin
          work_q.timing <= clamp_timing((TimingWidth + 2)'(work_timing_pred_q) +
                                        (TimingWidth + 2)'(work_error_q), TimingLimit);
        end
        work_q.timing_seq <= work_seq_q;
      end
      SqClip: begin
        work_clip_q <= clamp_timing((TimingWidth + 2)'(work_q.timing) +
                                    (TimingWidth + 2)'(work_request_offset), PiLimit);
      end

      // Integrator and word
      SqIntegrateWait: begin
        if (mul_done) begin
          work_q.freq <=
              sat_freq((MulResultWidth + 1)'(work_q.freq) + (MulResultWidth + 1)'(mul_result));
        end
      end
      SqProportionalWait: begin
        if (mul_done) begin
          work_prop_q <= WordSumWidth'(mul_result);
        end
      end
      SqWord: begin
        work_q.word <= sat_word(WordSumWidth'(((FreqWidth + 1)'(work_q.freq) + (FreqWidth + 1)'(1 << (WordShift - 1))) >>>
                          WordShift) +
            work_prop_q);
      end

      // Gears, capture average and lock
      SqGear: begin
        work_q.symbols <= (work_q.symbols == '1) ? work_q.symbols : work_q.symbols + 1'b1;
        if (work_start_q) begin
          work_q.timing <= '0;
          work_q.count <= '0;
          work_q.lock_run <= '0;
          work_q.locked <= 1'b0;
          work_q.averaged <= 1'b0;
          work_q.capture_sum <= '0;
          work_q.log2n <= work_log2n_q;
          work_q.gear <= (work_take_q[0] && (work_cfg.acq_len != '0)) ? GearAcquire : GearCapture;
        end else begin
          unique case (work_q.gear)
            GearAcquire: begin
              work_q.count <= work_q.count + 1'b1;
              if (work_q.count + 1'b1 >= work_cfg.acq_len) begin
                work_q.count <= '0;
                if (work_q.averaged) begin
                  work_q.gear <= (work_cfg.wide_len != '0) ? GearWide : GearNarrow;
                end else begin
                  work_q.gear <= GearCapture;
                  work_q.timing <= '0;
                  work_q.capture_sum <= '0;
                end
              end
            end
            GearCapture: begin
              work_q.count <= work_q.count + 1'b1;
              for (int pilot = 0; pilot < PilotsMax; pilot++) begin
                if (work_take_q[pilot]) begin
                  work_q.capture_sum[pilot] <= work_q.capture_sum[pilot] +
                      capture_sum_t'(signed'(work_residual_q[pilot]));
                end
              end
              if (work_q.count + 1'b1 >= (GearLenWidth'(1) << work_cfg.capture_log2)) begin
                work_capture_done_q <= 1'b1;
                work_q.count <= '0;
                work_q.averaged <= 1'b1;
                work_q.gear <= (work_cfg.wide_len != '0) ? GearWide : GearNarrow;
              end
            end
            GearWide: begin
              work_q.count <= work_q.count + 1'b1;
              if (work_q.count + 1'b1 >= work_cfg.wide_len) begin
                work_q.count <= '0;
                work_q.gear  <= GearNarrow;
              end
            end
            default: begin
            end
          endcase
        end
      end

      // Lock runs on the gear that the gear step left, so the symbol that
      // ends the wide gear already counts
      SqLock: begin
        if (work_q.gear == GearNarrow) begin
          if (!work_q.locked) begin
            if (magnitude(work_q.timing) <= 32'(work_cfg.lock_thresh)) begin
              work_q.lock_run <= work_q.lock_run + 1'b1;
              if (work_q.lock_run + 1'b1 >= work_cfg.lock_count) begin
                work_q.lock_run <= '0;
                work_q.locked <= 1'b1;
                work_lock_q <= 1'b1;
              end
            end else begin
              work_q.lock_run <= '0;
            end
          end else if (magnitude(work_q.timing) > 32'(work_cfg.loss_thresh)) begin
            work_q.lock_run <= work_q.lock_run + 1'b1;
            if (work_q.lock_run + 1'b1 >= work_cfg.loss_count) begin
              work_q.lock_run <= '0;
              work_q.locked <= 1'b0;
              work_lock_lost_q <= 1'b1;
              if (work_q.ref_valid[0] && (work_cfg.acq_len != '0)) begin
                work_q.gear <= GearAcquire;
              end else if (work_cfg.wide_len != '0) begin
                work_q.gear <= GearWide;
              end
            end
          end else begin
            work_q.lock_run <= '0;
          end
        end
      end

      // Capture average: rounded mean residual onto the reference
      SqAverage: begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          work_average_q[pilot] <= phase_t'((capture_sum_t'(work_q.capture_sum[pilot]) +
                                             (capture_sum_t'(1 << work_cfg.capture_log2) >>> 1)) >>>
                                            work_cfg.capture_log2);
        end
      end
      SqAverageApply: begin
        if (work_capture_done_q) begin
          for (int pilot = 0; pilot < PilotsMax; pilot++) begin
            if (work_take_q[pilot]) begin
              work_q.ref_phase[pilot] <= work_q.ref_phase[pilot] + work_average_q[pilot];
            end
          end
          work_q.capture_sum <= '0;
        end
      end

      // Whole samples go to the framer, one request at a time. After a
      // refused stuff we leave T to the VCXO until it is back inside the limit.
      SqRequest: begin
        if (!work_start_q && (work_q.gear != GearCapture) && !work_slip_pending_q &&
            !work_stuff_pending_q) begin
          work_stuff_q   <= (work_q.timing > RequestLimit) && !stuff_held_q[work_line_q&LineMask];
          work_slip_q    <= (work_q.timing < -RequestLimit);
          work_release_q <= (work_q.timing <= RequestLimit);
        end
      end
      default: begin
      end
    endcase
  end

  // Restarts: a pilot write or a start or stop at once, and a restart record
  // after the symbol that came before it
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      restart_now[line] = pilot_write[line] || (active_q[line] != loop_enable[line]);
      restart_queued[line] = 1'b0;
    end
    if ((seq_q == SqIdle) && record_take && !record_work && end_record.restart) begin
      restart_queued[LineIndexWidth'(end_record.line)&LineMask] = 1'b1;
    end
    if (work_restart_q && ((seq_q == SqWrite) || ((seq_q == SqPhase) && (work_take_q == '0)))) begin
      restart_queued[work_line_q&LineMask] = 1'b1;
    end
    restart = restart_now | restart_queued;
  end

  // Only the period start where the request should apply can show it. One
  // that control dropped shows nothing there, so we give up on it at the next
  // period start, or the loop would wait for it until a restart.
  assign request_over = ((start_seq == request_seq_q[start_line&LineMask]) && start_clear) ||
      (start_seq == request_seq_q[start_line&LineMask] + SeqWidth'(1));

  // Line state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        line_q[line] <= '0;
        period_seq_q[line] <= '0;
        period_move_q[line] <= '0;
        request_seq_q[line] <= '0;
      end
      active_q            <= '0;
      slip_pending_q      <= '0;
      stuff_pending_q     <= '0;
      stuff_held_q        <= '0;
      abort_q             <= '0;
      trk_ctl_slip        <= '0;
      trk_ctl_stuff       <= '0;
      trk_ctl_vcxo_update <= '0;
      trk_ctl_lock        <= '0;
      trk_ctl_lock_lost   <= '0;
    end else begin
      trk_ctl_slip        <= '0;
      trk_ctl_stuff       <= '0;
      trk_ctl_vcxo_update <= '0;
      trk_ctl_lock        <= '0;
      trk_ctl_lock_lost   <= '0;

      // Write-back of an update
      if ((seq_q == SqWrite) && !abort_q[work_line_q&LineMask] &&
          !restart_now[work_line_q&LineMask]) begin
        if (work_release_q) begin
          stuff_held_q[work_line_q&LineMask] <= 1'b0;
        end
      end

      // Period starts end pending requests and feed the slope
      if (start_valid) begin
        period_seq_q[start_line&LineMask]  <= start_seq;
        period_move_q[start_line&LineMask] <= start_move;
        if ((start_seq == request_seq_q[start_line&LineMask]) && start_refused &&
            stuff_pending_q[start_line&LineMask]) begin
          stuff_held_q[start_line&LineMask] <= 1'b1;
        end
        if (request_over) begin
          slip_pending_q[start_line&LineMask]  <= 1'b0;
          stuff_pending_q[start_line&LineMask] <= 1'b0;
        end
      end

      // Write back unless the line restarted meanwhile. A queued restart of the
      // same line overrides the fields below, after the write.
      if (seq_q == SqIdle) begin
        abort_q <= '0;
      end else begin
        abort_q <= abort_q | restart_now;
      end
      if ((seq_q == SqWrite) && !abort_q[work_line_q&LineMask] &&
          !restart_now[work_line_q&LineMask]) begin
        line_q[work_line_q&LineMask] <= work_q;
        trk_ctl_vcxo_update[work_line_q&LineMask] <= 1'b1;
        trk_ctl_lock[work_line_q&LineMask] <= work_lock_q;
        trk_ctl_lock_lost[work_line_q&LineMask] <= work_lock_lost_q;
        if (work_slip_q || work_stuff_q) begin
          request_seq_q[work_line_q&LineMask] <= work_seq_q + RequestApplyDistance;
        end
        if (work_slip_q) begin
          slip_pending_q[work_line_q&LineMask] <= 1'b1;
          trk_ctl_slip[work_line_q&LineMask]   <= 1'b1;
        end
        if (work_stuff_q) begin
          stuff_pending_q[work_line_q&LineMask] <= 1'b1;
          trk_ctl_stuff[work_line_q&LineMask]   <= 1'b1;
        end
      end

      for (int line = 0; line < NUM_LINES; line++) begin
        active_q[line] <= loop_enable[line];
        if (restart[line]) begin
          slip_pending_q[line]   <= 1'b0;
          stuff_pending_q[line]  <= 1'b0;
          stuff_held_q[line]     <= 1'b0;
          line_q[line].locked    <= 1'b0;
          line_q[line].lock_run  <= '0;
          line_q[line].ref_valid <= '0;
          line_q[line].averaged  <= 1'b0;
          line_q[line].count     <= '0;
          line_q[line].gear      <= loop_enable[line] ? GearWait : GearIdle;
          if (loop_enable[line] && !active_q[line]) begin
            line_q[line].freq    <= freq_t'(signed'(loop_cfg[line].vcxo_start)) <<< WordShift;
            line_q[line].symbols <= '0;
          end
        end
      end
    end
  end

  // Slope of the next record, zero until the loop has a reference. The sum and
  // the scaling take a register stage each.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        slope_ahead_q[line] <= '0;
        slope_log2n_q[line] <= '0;
      end
      slope_zero_q  <= '1;
      trk_ctl_slope <= '0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        slope_ahead_q[line] <= SlopeSumWidth'(line_q[line].timing) +
            ((period_seq_q[line] != line_q[line].timing_seq) ?
             SlopeSumWidth'(period_move_q[line]) * SlopeSumWidth'(OneSample) : SlopeSumWidth'(0));
        slope_log2n_q[line] <= line_q[line].log2n;
        slope_zero_q[line] <= (line_q[line].gear == GearIdle) || (line_q[line].gear == GearWait);
        if (slope_zero_q[line]) begin
          trk_ctl_slope[line] <= '0;
        end else if (slope_log2n_q[line] > Log2nWidth'(PhaseShiftBase)) begin
          trk_ctl_slope[line] <= SlopeWidth'((slope_ahead_q[line] + (SlopeSumWidth'(1) <<<
              (slope_log2n_q[line] - Log2nWidth'(PhaseShiftBase + 1)))) >>>
              (slope_log2n_q[line] - Log2nWidth'(PhaseShiftBase)));
        end else begin
          trk_ctl_slope[line] <= SlopeWidth'(slope_ahead_q[line] <<< (Log2nWidth'(PhaseShiftBase) -
              slope_log2n_q[line]));
        end
      end
    end
  end

  // Outputs
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      loop_active[line] = active_q[line];
      loop_running[line] = (line_q[line].gear != GearIdle) && (line_q[line].gear != GearWait);
      loop_slip_pending[line] = slip_pending_q[line];
      loop_stuff_pending[line] = stuff_pending_q[line];
      trk_ctl_vcxo_word[line] = line_q[line].word;
      loop_stat[line].gear = line_q[line].gear;
      loop_stat[line].locked = line_q[line].locked;
      loop_stat[line].slip_pending = slip_pending_q[line];
      loop_stat[line].stuff_pending = stuff_pending_q[line];
      loop_stat[line].timing = line_q[line].timing;
      loop_stat[line].freq = line_q[line].freq;
      loop_stat[line].word = line_q[line].word;
      loop_stat[line].slope = trk_ctl_slope[line];
      loop_stat[line].phase = line_q[line].phase;
      loop_stat[line].error = line_q[line].error;
      loop_stat[line].symbols = line_q[line].symbols;
      loop_stat[line].bin_re = line_q[line].sym_bins.re;
      loop_stat[line].bin_im = line_q[line].sym_bins.im;
    end
  end

endmodule
