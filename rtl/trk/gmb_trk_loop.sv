// Loop filter of the pilot tracker, one update at a time for all lines
//
// At the end of every measured symbol we take the symbol's record and its
// four bins, copy the line's loop state into a working copy, and step through
// phase, prediction, reference, error, integrator, word, gear, lock and request
// with one multiplier, then write the state back in one cycle. Restarts from
// the tags come in the same queue and apply after the symbol before them, while
// a pilot write or a stop applies at once and drops the update in work.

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
    input logic          [NUM_LINES-1:0]                line_armed,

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
    output logic [NUM_LINES-1:0][  SeqWidth-1:0] trk_ctl_lock_seq,
    output logic [NUM_LINES-1:0]                 trk_ctl_lock_lost
);

  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned MulAWidth = RecipWidth + 1;
  localparam int unsigned MulBWidth = TimingWidth;
  localparam int unsigned MulResultWidth = 64;
  localparam int unsigned MulShiftWidth = 6;
  localparam int unsigned WordSumWidth = FreqWidth - WordShift + 2;

  localparam timing_t TimingLimit = timing_t'(1) <<< TimingLimitLog2;
  localparam timing_t PiLimit = timing_t'(1) <<< PiClampLog2;
  localparam timing_t OneSample = timing_t'(1) <<< SampleShift;
  localparam timing_t RequestLimit = (timing_t'(1) <<< PiClampLog2) + (timing_t'(1) <<< 16);

  typedef logic signed [FreqWidth-1:0] freq_t;
  typedef logic signed [VcxoWidth-1:0] word_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [CaptureSumWidth-1:0] capture_sum_t;
  typedef logic signed [CaptureSumWidth:0] capture_half_t;
  typedef logic signed [MulResultWidth-1:0] mul_result_t;

  trk_loop_state_t                                       line_q               [NUM_LINES];
  logic            [      NUM_LINES-1:0]                 active_q;
  logic            [      NUM_LINES-1:0]                 abort_q;
  logic            [      NUM_LINES-1:0]                 restart;
  logic            [      NUM_LINES-1:0]                 restart_now;
  logic            [      NUM_LINES-1:0]                 restart_queued;
  logic            [      NUM_LINES-1:0]                 slip_pending;
  logic            [      NUM_LINES-1:0]                 stuff_pending;
  logic            [      NUM_LINES-1:0]                 stuff_held;
  logic                                                  write_valid;
  logic            [      NUM_LINES-1:0]                 line_running;
  timing_t         [      NUM_LINES-1:0]                 line_timing;
  logic            [      NUM_LINES-1:0][  SeqWidth-1:0] line_timing_seq;
  logic            [      NUM_LINES-1:0][Log2nWidth-1:0] line_log2n;
  logic                                                  record_take;
  logic                                                  record_work;

  // Working copy
  trk_step_e                                             seq_q;
  logic            [ LineIndexWidth-1:0]                 work_line_q;
  logic signed     [                1:0]                 work_move_q;
  logic                                                  work_recapture_q;
  logic            [       SeqWidth-1:0]                 work_seq_q;
  logic                                                  work_restart_q;
  logic            [     Log2nWidth-1:0]                 work_log2n_q;
  logic                                                  work_slip_pending_q;
  logic                                                  work_stuff_pending_q;
  trk_loop_gain_t                                        work_cfg_q;
  logic            [PilotIndexWidth-1:0]                 work_pilot_index;
  trk_loop_state_t                                       work_q;
  logic            [      PilotsMax-1:0]                 work_take_q;
  logic                                                  work_start_q;
  logic                                                  work_pilot_q;
  phase_t          [      PilotsMax-1:0]                 work_predicted_q;
  phase_t          [      PilotsMax-1:0]                 work_residual_q;
  error_t                                                work_error_q;
  timing_t                                               work_timing_pred_q;
  timing_t                                               work_clip_q;
  logic signed     [   WordSumWidth-1:0]                 work_prop_q;
  logic                                                  work_slip_q;
  logic                                                  work_stuff_q;
  logic                                                  work_release_q;
  logic                                                  work_lock_q;
  logic                                                  work_lock_lost_q;
  timing_t                                               work_request_offset;
  logic                                                  work_capture_done_q;
  logic                                                  work_capture_next;
  capture_half_t   [      PilotsMax-1:0]                 work_average_sum_q;
  phase_t          [      PilotsMax-1:0]                 work_average_q;
  phase_t          [      PilotsMax-1:0]                 work_ref_sum_q;
  trk_gear_state_t                                       gear_state;
  logic                                                  gear_capture_done;
  trk_gear_e                                             lock_gear;
  logic            [ LockCountWidth-1:0]                 lock_run;
  logic                                                  lock_locked;
  logic                                                  gear_lock;
  logic                                                  gear_lock_lost;

  // Shared units
  logic                                                  phase_start;
  logic                                                  phase_done;
  phase_t                                                phase_value;
  logic                                                  mul_start;
  logic signed     [      MulAWidth-1:0]                 mul_a;
  logic signed     [      MulBWidth-1:0]                 mul_b;
  logic            [  MulShiftWidth-1:0]                 mul_shift;
  logic                                                  mul_done;
  mul_result_t                                           mul_result;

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
        mul_a = MulAWidth'(work_cfg_q.mix);
        mul_b = MulBWidth'(signed'(work_q.error[0])) - MulBWidth'(signed'(work_q.error[1]));
        mul_shift = MulShiftWidth'(MixShift);
      end
      SqIntegrate: begin
        if (work_q.gear == GearAcquire) begin
          mul_start = 1'b1;
          mul_a = MulAWidth'(work_cfg_q.ka);
          mul_b = MulBWidth'(work_error_q);
          mul_shift = MulShiftWidth'(AcqShift);
        end else if (work_q.gear == GearWide || work_q.gear == GearNarrow) begin
          mul_start = 1'b1;
          mul_a = MulAWidth'((work_q.gear == GearWide) ? work_cfg_q.ki_wide : work_cfg_q.ki_narrow);
          mul_b = MulBWidth'(work_clip_q);
          mul_shift = MulShiftWidth'(IntShift);
        end
      end
      SqProportional: begin
        mul_start = (work_q.gear == GearWide || work_q.gear == GearNarrow);
        mul_a = MulAWidth'((work_q.gear == GearWide) ? work_cfg_q.kp_wide : work_cfg_q.kp_narrow);
        mul_b = MulBWidth'(work_clip_q);
        mul_shift = MulShiftWidth'(PropShift);
      end
      default: begin
      end
    endcase
  end

  // A request from the second to last acquisition symbol would land on the
  // first capture symbol and shift the reference by a whole sample, so that
  // update requests nothing
  assign work_capture_next = (work_q.gear == GearAcquire) && !work_q.averaged &&
      (work_q.count == work_cfg_q.acq_len - 1'b1);

  // A pending request counts as already done
  assign work_request_offset = work_slip_pending_q ? OneSample :
      (work_stuff_pending_q ? -OneSample : timing_t'(0));

  assign phase_start = (seq_q == SqPhase) && work_take_q[work_pilot_q];

  // A restart record has no bins, and any other record waits for its own
  assign record_take = (seq_q == SqIdle) && end_valid && (!end_record.ended || bins_valid);
  assign record_work = end_record.ended && end_record.measured &&
      (line_q[LineIndexWidth'(end_record.line)&LineMask].gear != GearIdle) &&
      !line_armed[LineIndexWidth'(end_record.line)&LineMask];
  assign end_ready = record_take;
  assign bins_ready = record_take && end_record.ended;

  gmb_trk_step #(
      .NUM_LINES(NUM_LINES)
  ) u_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_take (record_take),
      .record_work (record_work),
      .record_line (LineIndexWidth'(end_record.line) & LineMask),
      .take        (work_take_q),
      .start       (work_start_q),
      .phase_done  (phase_done),
      .mul_start   (mul_start),
      .mul_done    (mul_done),
      .seq_q       (seq_q),
      .work_line_q (work_line_q),
      .work_pilot_q(work_pilot_q)
  );

  gmb_trk_gear u_gear (
      .state       (work_q),
      .cfg         (work_cfg_q),
      .take        (work_take_q),
      .start       (work_start_q),
      .log2n       (work_log2n_q),
      .residual    (work_residual_q),
      .gear_state  (gear_state),
      .capture_done(gear_capture_done),
      .lock_gear   (lock_gear),
      .lock_run    (lock_run),
      .lock_locked (lock_locked),
      .lock        (gear_lock),
      .lock_lost   (gear_lock_lost)
  );

  // Working registers
  always_ff @(posedge clk) begin
    unique case (seq_q)
      SqIdle: begin
        if (record_take) begin
          work_cfg_q <= loop_cfg[LineIndexWidth'(end_record.line)&LineMask].gain;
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

      // Phases, zero for a pilot that takes no part, and its bins as well
      SqPhase: begin
        if (!work_take_q[work_pilot_q]) begin
          work_q.phase[work_pilot_q] <= '0;
          work_q.error[work_pilot_q] <= '0;
          work_q.sym_bins.re[work_pilot_q] <= '0;
          work_q.sym_bins.im[work_pilot_q] <= '0;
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

      // Gears, then lock on the gear that the gear step left
      SqGear: begin
        work_q.symbols <= gear_state.symbols;
        work_q.timing <= gear_state.timing;
        work_q.count <= gear_state.count;
        work_q.lock_run <= gear_state.lock_run;
        work_q.locked <= gear_state.locked;
        work_q.averaged <= gear_state.averaged;
        work_q.capture_sum <= gear_state.capture_sum;
        work_q.log2n <= gear_state.log2n;
        work_q.gear <= gear_state.gear;
        if (gear_capture_done) begin
          work_capture_done_q <= 1'b1;
        end
      end
      SqLock: begin
        work_q.lock_run <= lock_run;
        work_q.locked <= lock_locked;
        work_q.gear <= lock_gear;
        if (gear_lock) begin
          work_lock_q <= 1'b1;
        end
        if (gear_lock_lost) begin
          work_lock_lost_q <= 1'b1;
        end
      end

      // Capture average: rounded mean residual onto the reference. Shift,
      // rounding, sum and write-back take a step each, so that none of them
      // shares a cycle with the line select or with the reference step's
      // subtract. We shift by one bit less first and then round with an
      // increment, which gives (S + 2^(c-1)) >> c without a full add after the
      // shift amount's decode. The top bit keeps S << 1 for c = 0.
      SqAverage: begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          if (work_cfg_q.capture_log2 == '0) begin
            work_average_sum_q[pilot] <= capture_half_t'(capture_sum_t'(work_q.capture_sum[pilot]))
                <<< 1;
          end else begin
            work_average_sum_q[pilot] <= capture_half_t'(capture_sum_t'(work_q.capture_sum[pilot]))
                >>> (work_cfg_q.capture_log2 - 1'b1);
          end
        end
      end
      SqAverageShift: begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          work_average_q[pilot] <= phase_t'((work_average_sum_q[pilot] + capture_half_t'(1)) >>> 1);
        end
      end
      SqAverageApply: begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          work_ref_sum_q[pilot] <= work_q.ref_phase[pilot] + work_average_q[pilot];
        end
      end
      SqAverageWrite: begin
        if (work_capture_done_q) begin
          for (int pilot = 0; pilot < PilotsMax; pilot++) begin
            if (work_take_q[pilot]) begin
              work_q.ref_phase[pilot] <= work_ref_sum_q[pilot];
            end
          end
          work_q.capture_sum <= '0;
        end
      end

      // Whole samples go to the framer, one request at a time. After a
      // refused stuff we leave T to the VCXO until it is back inside the limit.
      SqRequest: begin
        if (!work_start_q && (work_q.gear != GearCapture) && !work_capture_next &&
            !work_slip_pending_q && !work_stuff_pending_q) begin
          work_stuff_q   <= (work_q.timing > RequestLimit) && !stuff_held[work_line_q&LineMask];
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

  assign write_valid = (seq_q == SqWrite) && !abort_q[work_line_q&LineMask] &&
      !restart_now[work_line_q&LineMask];

  // Line state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        line_q[line] <= '0;
        trk_ctl_lock_seq[line] <= '0;
      end
      active_q            <= '0;
      abort_q             <= '0;
      trk_ctl_vcxo_update <= '0;
      trk_ctl_lock        <= '0;
      trk_ctl_lock_lost   <= '0;
    end else begin
      trk_ctl_vcxo_update <= '0;
      trk_ctl_lock        <= '0;
      trk_ctl_lock_lost   <= '0;

      // Write back unless the line restarted meanwhile. A queued restart of the
      // same line overrides the fields below, after the write.
      if (seq_q == SqIdle) begin
        abort_q <= '0;
      end else begin
        abort_q <= abort_q | restart_now;
      end
      if (write_valid) begin
        line_q[work_line_q&LineMask] <= work_q;
        trk_ctl_vcxo_update[work_line_q&LineMask] <= 1'b1;
        trk_ctl_lock[work_line_q&LineMask] <= work_lock_q;
        if (work_lock_q) begin
          trk_ctl_lock_seq[work_line_q&LineMask] <= work_seq_q;
        end
        trk_ctl_lock_lost[work_line_q&LineMask] <= work_lock_lost_q;
      end

      for (int line = 0; line < NUM_LINES; line++) begin
        active_q[line] <= loop_enable[line];
        if (restart[line]) begin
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

  gmb_trk_request #(
      .NUM_LINES(NUM_LINES)
  ) u_request (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .start_line     (start_line),
      .start_seq      (start_seq),
      .start_clear    (start_clear),
      .start_refused  (start_refused),
      .write_valid    (write_valid),
      .write_line     (work_line_q),
      .write_seq      (work_seq_q),
      .write_slip     (work_slip_q),
      .write_stuff    (work_stuff_q),
      .write_release  (work_release_q),
      .restart        (restart),
      .slip_pending_q (slip_pending),
      .stuff_pending_q(stuff_pending),
      .stuff_held_q   (stuff_held),
      .trk_ctl_slip   (trk_ctl_slip),
      .trk_ctl_stuff  (trk_ctl_stuff)
  );

  gmb_trk_slope #(
      .NUM_LINES(NUM_LINES)
  ) u_slope (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .start_line     (start_line),
      .start_seq      (start_seq),
      .start_move     (start_move),
      .line_running   (line_running),
      .line_timing    (line_timing),
      .line_timing_seq(line_timing_seq),
      .line_log2n     (line_log2n),
      .trk_ctl_slope  (trk_ctl_slope)
  );

  // Outputs
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      line_running[line] = (line_q[line].gear != GearIdle) && (line_q[line].gear != GearWait);
      line_timing[line] = line_q[line].timing;
      line_timing_seq[line] = line_q[line].timing_seq;
      line_log2n[line] = line_q[line].log2n;
      loop_active[line] = active_q[line];
      loop_running[line] = line_running[line];
      loop_slip_pending[line] = slip_pending[line];
      loop_stuff_pending[line] = stuff_pending[line];
      trk_ctl_vcxo_word[line] = line_q[line].word;
      loop_stat[line].gear = line_q[line].gear;
      loop_stat[line].locked = line_q[line].locked;
      loop_stat[line].slip_pending = slip_pending[line];
      loop_stat[line].stuff_pending = stuff_pending[line];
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
