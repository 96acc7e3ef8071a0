// TEQ training sequencer of one line
//
// A start waits for the line's pilot lock, runs a correlation job, hands the
// correlations to the solver and, if the solver finds taps, switches the TEQ
// bank together with the symbol offset of the chosen delay. Each step is a
// command that firmware could also give by hand. A soft reset of the line
// drops the sequence at once without an event.

module gmb_ctl_tseq
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic                      cancel,
    input logic [   OffsetWidth-1:0] adjust,
    input logic                      line_locked,
    input logic                      cor_ctl_done,
    input logic                      cor_ctl_saturated,
    input logic                      job_end,
    input logic                      job_ok,
    input logic [CorDelay0Width-1:0] job_delay,
    input logic                      bank_pending,
    input logic                      offset_pending,

    output ctl_tseq_cmd_t                          tseq_cmd,
    output logic                                   tseq_busy,
    output logic                                   tseq_done,
    output logic                                   tseq_failed,
    output ctl_tseq_step_e                         tseq_step,
    output logic           [TseqRestartsWidth-1:0] tseq_restarts,
    output logic                                   tseq_done_event,
    output logic                                   tseq_failed_event
);

  // A correlator done pulse this soon after a start still belongs to the job
  // that the start replaced, so we ignore it.
  localparam int unsigned CorGuardCycles = 4;
  localparam int unsigned GuardWidth = $clog2(CorGuardCycles + 1);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_LOCK,
    SEQ_CORRELATE,
    SEQ_COR_CHECK,
    SEQ_SOLVE,
    SEQ_SWITCH_ISSUE,
    SEQ_SWITCH_WAIT
  } seq_state_e;

  seq_state_e                             state_q;
  ctl_tseq_step_e                         step_q;
  logic                                   done_q;
  logic                                   failed_q;
  logic           [TseqRestartsWidth-1:0] restarts_q;
  logic           [       GuardWidth-1:0] guard_q;
  logic                                   locked_q;
  logic                                   lock_lost;
  logic                                   cor_done_seen;
  logic                                   cor_start_next;
  logic                                   job_start_next;
  logic                                   bank_switch_next;
  logic                                   finish_ok;
  logic                                   finish_fail;
  ctl_tseq_cmd_t                          cmd_q;

  assign lock_lost = locked_q && !line_locked;
  assign cor_done_seen = cor_ctl_done && (guard_q == '0);

  // Step decisions
  always_comb begin
    cor_start_next   = 1'b0;
    job_start_next   = 1'b0;
    bank_switch_next = 1'b0;
    finish_ok        = 1'b0;
    finish_fail      = 1'b0;
    unique case (state_q)
      SEQ_LOCK:        cor_start_next = line_locked;
      SEQ_CORRELATE:   cor_start_next = !cor_done_seen && lock_lost;
      SEQ_COR_CHECK: begin
        finish_fail    = cor_ctl_saturated;
        job_start_next = !cor_ctl_saturated;
      end
      SEQ_SOLVE: begin
        bank_switch_next = job_end && job_ok;
        finish_fail      = job_end && !job_ok;
      end
      SEQ_SWITCH_WAIT: finish_ok = !bank_pending && !offset_pending;
      default:         ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else if (cancel) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE: if (start) state_q <= SEQ_LOCK;
        SEQ_LOCK: if (line_locked) state_q <= SEQ_CORRELATE;
        SEQ_CORRELATE: if (cor_done_seen) state_q <= SEQ_COR_CHECK;
        SEQ_COR_CHECK: state_q <= cor_ctl_saturated ? SEQ_IDLE : SEQ_SOLVE;
        SEQ_SOLVE: if (job_end) state_q <= job_ok ? SEQ_SWITCH_ISSUE : SEQ_IDLE;
        SEQ_SWITCH_ISSUE: state_q <= SEQ_SWITCH_WAIT;
        SEQ_SWITCH_WAIT: if (finish_ok) state_q <= SEQ_IDLE;
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  // Visible step, kept after the sequence ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= TSEQ_IDLE;
    end else if (!cancel) begin
      if ((state_q == SEQ_IDLE) && start) begin
        step_q <= TSEQ_LOCK;
      end else if ((state_q == SEQ_LOCK) && line_locked) begin
        step_q <= TSEQ_CORRELATE;
      end else if (job_start_next) begin
        step_q <= TSEQ_SOLVE;
      end else if (bank_switch_next) begin
        step_q <= TSEQ_SWITCH;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      failed_q <= 1'b0;
    end else if ((state_q == SEQ_IDLE) && start && !cancel) begin
      done_q   <= 1'b0;
      failed_q <= 1'b0;
    end else if (!cancel) begin
      if (finish_ok || finish_fail) done_q <= 1'b1;
      if (finish_fail) failed_q <= 1'b1;
    end
  end

  // Correlation restarts after a loss of lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarts_q <= '0;
    end else if ((state_q == SEQ_IDLE) && start && !cancel) begin
      restarts_q <= '0;
    end else if ((state_q == SEQ_CORRELATE) && cor_start_next && !cancel && (restarts_q != '1)) begin
      restarts_q <= restarts_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (cor_start_next) begin
      guard_q <= GuardWidth'(CorGuardCycles);
    end else if (guard_q != '0) begin
      guard_q <= guard_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else begin
      locked_q <= line_locked;
    end
  end

  // Commands, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q.cor_start   <= cor_start_next && !cancel;
      cmd_q.job_start   <= job_start_next && !cancel;
      cmd_q.bank_switch <= bank_switch_next && !cancel;
      if (bank_switch_next) begin
        cmd_q.offset <= OffsetWidth'(job_delay) + adjust;
      end
    end
  end

  assign tseq_cmd          = cmd_q;
  assign tseq_busy         = (state_q != SEQ_IDLE);
  assign tseq_done         = done_q;
  assign tseq_failed       = failed_q;
  assign tseq_step         = step_q;
  assign tseq_restarts     = restarts_q;
  assign tseq_done_event   = finish_ok && !cancel;
  assign tseq_failed_event = finish_fail && !cancel;

endmodule
