// TEQ training sequencer of one line
//
// A start runs the steps from FIRST to LAST: wait for pilot lock, correlate,
// solve, switch the TEQ bank with the chosen offset, average the FEQ training
// symbols, take the reference symbol and switch to data mode. Every step
// issues the command that firmware would write, in the cycle after the step
// before it ended, and then waits for that command's own outcome. A soft reset
// drops the sequence without an event, and a disable ends it as failed.

module gmb_ctl_tseq
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           start,
    input ctl_tseq_step_e start_first,
    input ctl_tseq_step_e start_last,
    input logic           cancel,
    input logic           disable_now,

    input logic           [   OffsetWidth-1:0] adjust,
    input ctl_tseq_data_t                      data_mode,
    input logic           [CorDelay0Width-1:0] slv_delay,
    input logic           [    EpochWidth-1:0] line_epoch,
    input logic           [      SeqWidth-1:0] line_seq,

    input logic line_locked,
    input logic cor_ctl_done,
    input logic cor_ctl_saturated,
    input logic job_end,
    input logic job_ok,
    input logic bank_pending,
    input logic offset_pending,
    input logic train_averaged,
    input logic train_done,
    input logic frame_applied,
    input logic load_swapped,

    output ctl_tseq_cmd_t                          tseq_cmd,
    output logic                                   tseq_busy,
    output logic                                   tseq_late,
    output logic                                   tseq_done,
    output logic                                   tseq_failed,
    output ctl_tseq_step_e                         tseq_step,
    output logic           [TseqRestartsWidth-1:0] tseq_restarts,
    output logic                                   tseq_done_event,
    output logic                                   tseq_failed_event,
    output logic           [        TseqSteps-1:0] step_done_event,
    output logic           [        TseqSteps-1:0] step_failed_event
);

  // A correlator done pulse this soon after a start still belongs to the job
  // that the start replaced, so we ignore it.
  localparam int unsigned CorGuardCycles = 4;
  localparam int unsigned GuardWidth = $clog2(CorGuardCycles + 1);

  // A reference symbol lost on its way back from the FFT engine never
  // trains, so REFERENCE gives up after this many of the line's periods.
  localparam logic [SeqWidth-1:0] RefLimitPeriods = SeqWidth'(TseqRefLimitPeriods);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_ISSUE,
    SEQ_WAIT,
    SEQ_COR_CHECK,
    SEQ_SWAP_WAIT
  } seq_state_e;

  seq_state_e                             state_q;
  ctl_tseq_step_e                         step_q;
  ctl_tseq_step_e                         last_q;
  ctl_tseq_step_e                         next_step;
  logic                                   done_q;
  logic                                   failed_q;
  logic           [TseqRestartsWidth-1:0] restarts_q;
  logic           [       GuardWidth-1:0] guard_q;
  logic                                   locked_q;
  logic           [         SeqWidth-1:0] ref_seq_q;

  logic                                   stop;
  logic                                   begin_run;
  logic                                   lock_lost;
  logic                                   cor_done_seen;
  logic                                   cor_restart;
  logic                                   step_ok;
  logic                                   step_fail;
  logic                                   finish_ok;
  logic                                   advance;
  logic                                   to_check;
  logic                                   to_swap;
  logic                                   load_arm;
  logic                                   adapt_set;
  logic                                   ref_expired;

  assign stop = cancel || disable_now;
  assign begin_run = (state_q == SEQ_IDLE) && start && !stop;
  assign lock_lost = locked_q && !line_locked;
  assign cor_done_seen = cor_ctl_done && (guard_q == '0);
  assign next_step = ctl_tseq_step_e'(step_q + 1'b1);
  assign ref_expired = (SeqWidth'(line_seq - ref_seq_q) >= RefLimitPeriods);

  // Step outcomes
  always_comb begin
    step_ok     = 1'b0;
    step_fail   = 1'b0;
    to_check    = 1'b0;
    to_swap     = 1'b0;
    cor_restart = 1'b0;
    load_arm    = 1'b0;
    adapt_set   = 1'b0;
    unique case (state_q)
      SEQ_WAIT: begin
        unique case (step_q)
          TSEQ_LOCK: step_ok = line_locked;
          TSEQ_CORRELATE: begin
            to_check    = cor_done_seen;
            cor_restart = !cor_done_seen && lock_lost;
          end
          TSEQ_SOLVE: begin
            step_ok   = job_end && job_ok;
            step_fail = job_end && !job_ok;
          end
          TSEQ_SWITCH: step_ok = !bank_pending && !offset_pending;
          TSEQ_AVERAGE: step_ok = train_averaged;
          TSEQ_REFERENCE: begin
            step_ok   = train_done;
            step_fail = !train_done && ref_expired;
          end

          // DATA, the only step left, because a wait never has step 0
          default: begin
            to_swap   = frame_applied && data_mode.swap;
            load_arm  = frame_applied && data_mode.swap;
            adapt_set = frame_applied && !data_mode.swap && data_mode.adapt;
            step_ok   = frame_applied && !data_mode.swap;
          end
        endcase
      end
      SEQ_COR_CHECK: begin
        step_ok   = !cor_ctl_saturated;
        step_fail = cor_ctl_saturated;
      end
      SEQ_SWAP_WAIT: begin
        step_ok   = load_swapped;
        adapt_set = load_swapped && data_mode.adapt;
      end
      default: ;
    endcase
  end

  assign finish_ok = step_ok && (step_q == last_q);
  assign advance   = step_ok && (step_q != last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else if (stop) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE:  if (start) state_q <= SEQ_ISSUE;
        SEQ_ISSUE: state_q <= SEQ_WAIT;
        default: begin
          if (finish_ok || step_fail) begin
            state_q <= SEQ_IDLE;
          end else if (advance) begin
            state_q <= SEQ_ISSUE;
          end else if (to_check) begin
            state_q <= SEQ_COR_CHECK;
          end else if (to_swap) begin
            state_q <= SEQ_SWAP_WAIT;
          end
        end
      endcase
    end
  end

  // Visible step, kept after the sequence ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= TSEQ_IDLE;
      last_q <= TSEQ_IDLE;
    end else if (begin_run) begin
      step_q <= start_first;
      last_q <= start_last;
    end else if (advance && !stop) begin
      step_q <= next_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      failed_q <= 1'b0;
    end else if (begin_run) begin
      done_q   <= 1'b0;
      failed_q <= 1'b0;
    end else if (disable_now && tseq_busy) begin
      done_q   <= 1'b1;
      failed_q <= 1'b1;
    end else if (!stop) begin
      if (finish_ok || step_fail) done_q <= 1'b1;
      if (step_fail) failed_q <= 1'b1;
    end
  end

  // Correlation restarts after a loss of lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarts_q <= '0;
    end else if (begin_run) begin
      restarts_q <= '0;
    end else if (cor_restart && !stop && (restarts_q != '1)) begin
      restarts_q <= restarts_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (tseq_cmd.cor_start) begin
      guard_q <= GuardWidth'(CorGuardCycles);
    end else if (guard_q != '0) begin
      guard_q <= guard_q - 1'b1;
    end
  end

  // Period of the reference request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_seq_q <= '0;
    end else if ((state_q == SEQ_ISSUE) && (step_q == TSEQ_REFERENCE)) begin
      ref_seq_q <= line_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
    end else begin
      locked_q <= line_locked;
    end
  end

  // Commands
  // They act in the issue cycle, like a firmware write accepted in that cycle,
  // so the pending flags that a step waits on are up when its wait begins.
  always_comb begin
    tseq_cmd             = '0;
    tseq_cmd.offset      = OffsetWidth'(slv_delay) + adjust;
    tseq_cmd.train_epoch = line_epoch;
    tseq_cmd.frame_log2n = data_mode.log2n;
    tseq_cmd.frame_ce    = data_mode.ce;
    tseq_cmd.load_seq    = line_seq;
    if (!stop) begin
      if (state_q == SEQ_ISSUE) begin
        unique case (step_q)
          TSEQ_CORRELATE: tseq_cmd.cor_start = 1'b1;
          TSEQ_SOLVE:     tseq_cmd.job_start = 1'b1;
          TSEQ_SWITCH:    tseq_cmd.bank_switch = 1'b1;
          TSEQ_AVERAGE:   tseq_cmd.train_start = 1'b1;
          TSEQ_REFERENCE: tseq_cmd.ref_send = 1'b1;
          TSEQ_DATA:      tseq_cmd.frame_load = 1'b1;
          default:        ;
        endcase
      end
      tseq_cmd.cor_start = tseq_cmd.cor_start || cor_restart;
      tseq_cmd.load_arm  = load_arm;
      tseq_cmd.adapt_set = adapt_set;
    end
  end

  // Events
  always_comb begin
    step_done_event   = '0;
    step_failed_event = '0;
    for (int step = 1; step <= TseqSteps; step++) begin
      if (step_q == ctl_tseq_step_e'(step)) begin
        step_done_event[step-1]   = step_ok && !stop;
        step_failed_event[step-1] = (step_fail && !stop) || (disable_now && tseq_busy);
      end
    end
  end

  assign tseq_busy         = (state_q != SEQ_IDLE);
  assign tseq_late         = tseq_busy && (last_q >= TSEQ_AVERAGE);
  assign tseq_done         = done_q;
  assign tseq_failed       = failed_q;
  assign tseq_step         = step_q;
  assign tseq_restarts     = restarts_q;
  assign tseq_done_event   = finish_ok && !stop;
  assign tseq_failed_event = (step_fail && !stop) || (disable_now && tseq_busy);

endmodule
