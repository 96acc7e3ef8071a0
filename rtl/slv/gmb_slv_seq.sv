// Solver sequencer
//
// Runs one job at a time: conversion, the two Ryy factorizations, then for
// each delay Z, R_delta, its shifted factorization with up to three retries,
// the inverse iterations and the MSE, and last the taps of the best delay.
// Every step is a pass of the issue unit or a scalar operation on the lanes,
// and we wait for each to finish, so all loop counts come from the job alone.

module gmb_slv_seq
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         queue_engine_valid,
    input  gmb_slv_job_t queue_engine_job,
    input  logic         queue_engine_aborted,
    output logic         engine_queue_take,
    output logic         engine_queue_done,
    input  logic         queue_engine_abort,

    output gmb_slv_job_t seq_job,
    output logic         seq_kill,

    output logic      seq_issue_start,
    output slv_pass_t seq_pass,
    input  logic      issue_seq_done,

    output logic        seq_lanes_scalar_valid,
    output slv_scalar_e seq_lanes_scalar_op,
    output fp_t         seq_lanes_scalar_a,
    output fp_t         seq_lanes_scalar_b,
    input  logic        lanes_seq_scalar_valid,
    input  fp_t         lanes_seq_scalar_result,

    output logic                    seq_data_write_work,
    output logic                    seq_data_write_rcp,
    output logic [SlvElemWidth-1:0] seq_data_index,
    output fp_t                     seq_data_value,
    output logic                    seq_data_b_start,
    output logic                    seq_data_b_keep,
    output logic                    seq_data_b_best,
    input  fp_t                     data_seq_work,
    input  fp_t                     data_seq_rcp,
    input  fp_t                     data_seq_dot,
    input  fp_t                     data_seq_base,

    output logic seq_cor_start,
    input  logic cor_seq_done,

    output logic                               seq_taps_start,
    input  logic                               taps_seq_cond,
    input  logic signed [SlvTapScaleWidth-1:0] taps_seq_scale,
    input  logic                               taps_seq_commit,

    output logic            slv_ctl_done,
    output gmb_slv_result_t slv_ctl_result
);

  localparam int unsigned AbortWidth = 6;
  localparam logic [AbortWidth-1:0] AbortDrain = 6'd40;

  typedef enum logic [1:0] {
    CHOL_RYY_PLAIN,
    CHOL_RYY_LOADED,
    CHOL_RDELTA
  } chol_e;

  typedef logic signed [FpExpCalcWidth-1:0] shift_t;

  slv_seq_state_e                           state_q;
  slv_seq_state_e                           return_q;
  gmb_slv_job_t                             job_q;
  slv_pass_t                                pass_q;
  logic                                     issue_start_q;
  logic                                     scalar_valid_q;
  slv_scalar_e                              scalar_op_q;
  fp_t                                      scalar_a_q;
  fp_t                                      scalar_b_q;
  fp_t                                      scalar_q;
  logic                                     cor_start_q;
  logic                                     taps_start_q;
  logic                                     b_start_q;
  logic                                     b_keep_q;
  logic                                     b_best_q;
  logic            [        AbortWidth-1:0] abort_count_q;

  // Loops
  chol_e                                    chol_q;
  slv_index_t                               loop_q;
  slv_index_t                               chol_size_q;
  logic            [SlvDelayIndexWidth-1:0] delay_q;
  logic            [       SlvExpWidth-1:0] iteration_q;
  logic            [                   1:0] attempt_q;
  logic                                     final_q;

  // Scalars
  fp_t                                      delta_q;
  fp_t                                      ryy0_q;
  fp_t                                      mean_diag_q;
  fp_t                                      sigma_q;
  fp_t                                      rn_q;
  fp_t                                      xq_q;
  fp_t                                      mu_q;

  // Best delay
  logic                                     have_best_q;
  logic            [SlvDelayIndexWidth-1:0] best_delay_q;
  fp_t                                      best_mu_q;
  fp_t                                      best_rho_q;
  logic            [      SlvDelaysMax-1:0] failed_q;
  gmb_slv_result_t                          result_q;

  logic                                     busy;
  logic                                     taps_done;
  slv_index_t                               window;
  slv_index_t                               taps;
  fp_t                                      pivot_floor_q;
  logic                                     pivot_ok_q;
  logic                                     pivot_ok;
  logic                                     last_delay;
  logic                                     last_iteration;
  logic                                     better;
  shift_t                                   shift_exponent;

  assign window = slv_index_t'(job_q.window);
  assign taps = slv_index_t'(job_q.taps);
  assign busy = (state_q != SEQ_IDLE) && (state_q != SEQ_ABORT) && (state_q != SEQ_DONE);
  assign taps_done = (state_q == SEQ_TAPS) && taps_seq_commit;
  assign seq_kill = busy && queue_engine_abort && !taps_done;
  assign engine_queue_take = (state_q == SEQ_IDLE) && queue_engine_valid;

  // A pivot passes if finite, above zero and at least 2^-T of its diagonal.
  // The floor is taken with d and the outcome registered, to keep the test
  // off the path into the next scalar operands.
  assign pivot_ok = fp_is_finite(
      scalar_q[FpWidth-2:0]
  ) && fp_positive(
      scalar_q
  ) && !fp_is_nan(
      pivot_floor_q[FpWidth-2:0]
  ) && !fp_less(
      scalar_q, pivot_floor_q
  );

  assign last_delay = (delay_q == SlvDelayIndexWidth'(job_q.delays - SlvDelaysWidth'(1)));
  assign last_iteration = (iteration_q == job_q.iterations - SlvExpWidth'(1));
  assign better = !have_best_q || fp_less(mu_q, best_mu_q);
  assign shift_exponent = shift_t'(attempt_q) * shift_t'(SlvShiftStepExp)
      - shift_t'(job_q.shift_exp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      return_q       <= SEQ_IDLE;
      job_q          <= '0;
      pass_q         <= '0;
      issue_start_q  <= 1'b0;
      scalar_valid_q <= 1'b0;
      scalar_op_q    <= SCALAR_ADD;
      scalar_a_q     <= '0;
      scalar_b_q     <= '0;
      scalar_q       <= '0;
      cor_start_q    <= 1'b0;
      taps_start_q   <= 1'b0;
      b_start_q      <= 1'b0;
      b_keep_q       <= 1'b0;
      b_best_q       <= 1'b0;
      abort_count_q  <= '0;
      chol_q         <= CHOL_RYY_PLAIN;
      loop_q         <= '0;
      chol_size_q    <= '0;
      delay_q        <= '0;
      iteration_q    <= '0;
      attempt_q      <= '0;
      final_q        <= 1'b0;
      delta_q        <= '0;
      pivot_floor_q  <= '0;
      pivot_ok_q     <= 1'b0;
      ryy0_q         <= '0;
      mean_diag_q    <= '0;
      sigma_q        <= '0;
      rn_q           <= '0;
      xq_q           <= '0;
      mu_q           <= '0;
      have_best_q    <= 1'b0;
      best_delay_q   <= '0;
      best_mu_q      <= '0;
      best_rho_q     <= '0;
      failed_q       <= '0;
      result_q       <= '0;
    end else begin
      issue_start_q  <= 1'b0;
      scalar_valid_q <= 1'b0;
      pivot_ok_q     <= pivot_ok;
      cor_start_q    <= 1'b0;
      taps_start_q   <= 1'b0;
      b_start_q      <= 1'b0;
      b_keep_q       <= 1'b0;
      b_best_q       <= 1'b0;

      if (seq_kill) begin
        state_q         <= SEQ_ABORT;
        abort_count_q   <= AbortDrain;
        result_q        <= '0;
        result_q.line   <= job_q.line;
        result_q.gen    <= job_q.gen;
        result_q.status <= SLV_ABORTED;
      end else begin
        case (state_q)
          SEQ_IDLE: begin
            if (queue_engine_valid) begin
              job_q         <= queue_engine_job;
              result_q      <= '0;
              result_q.line <= queue_engine_job.line;
              result_q.gen  <= queue_engine_job.gen;
              have_best_q   <= 1'b0;
              failed_q      <= '0;
              if (queue_engine_aborted) begin
                result_q.status <= SLV_ABORTED;
                state_q         <= SEQ_DONE;
              end else begin
                cor_start_q <= 1'b1;
                state_q     <= SEQ_CONVERT;
              end
            end
          end

          SEQ_CONVERT: begin
            if (cor_seq_done) begin
              chol_q          <= CHOL_RYY_PLAIN;
              chol_size_q     <= slv_index_t'(job_q.taps);
              delta_q         <= FpPosZero;
              pass_q.matrix_g <= 1'b1;
              loop_q          <= '0;
              state_q         <= SEQ_CHOL_DIAG;
            end
          end

          // Cholesky, one column per round
          SEQ_CHOL_DIAG: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_CHOL_DIAG;
            pass_q.row    <= loop_q;
            pass_q.size   <= chol_size_q;
            return_q      <= SEQ_CHOL_D;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_CHOL_D: begin
            if ((chol_q == CHOL_RYY_PLAIN) && (loop_q == '0)) begin
              ryy0_q <= data_seq_base;
            end
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_ADD;
            scalar_a_q     <= data_seq_base;
            scalar_b_q     <= delta_q;
            return_q       <= SEQ_CHOL_P;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_CHOL_P: begin
            pivot_floor_q  <= fp_scale(scalar_q, -shift_t'(job_q.pivot_exp));
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_ADD;
            scalar_a_q     <= scalar_q;
            scalar_b_q     <= {~data_seq_dot[FpWidth-1], data_seq_dot[FpWidth-2:0]};
            return_q       <= SEQ_CHOL_TEST;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_CHOL_TEST: state_q <= SEQ_CHOL_DECIDE;

          SEQ_CHOL_DECIDE: begin
            if (!pivot_ok_q) begin
              if (chol_q != CHOL_RDELTA) begin
                result_q.status <= SLV_COND;
                state_q         <= SEQ_DONE;
              end else if (attempt_q != 2'(SlvAttempts - 1)) begin
                attempt_q <= attempt_q + 2'd1;
                loop_q    <= '0;
                state_q   <= SEQ_RD_LOAD;
              end else begin
                state_q <= SEQ_DELAY_FAIL;
              end
            end else begin
              scalar_valid_q <= 1'b1;
              scalar_op_q    <= SCALAR_SQRT;
              scalar_a_q     <= scalar_q;
              return_q       <= SEQ_CHOL_RCP;
              state_q        <= SEQ_WAIT_SCALAR;
            end
          end

          SEQ_CHOL_RCP: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= FpOne;
            scalar_b_q     <= scalar_q;
            return_q       <= SEQ_CHOL_WRITE;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_CHOL_WRITE: state_q <= SEQ_CHOL_OFF;

          SEQ_CHOL_OFF: begin
            if (loop_q + slv_index_t'(1) < chol_size_q) begin
              issue_start_q <= 1'b1;
              pass_q.kind   <= PASS_CHOL_OFF;
              return_q      <= SEQ_CHOL_NEXT;
              state_q       <= SEQ_WAIT_PASS;
            end else begin
              state_q <= SEQ_CHOL_NEXT;
            end
          end

          SEQ_CHOL_NEXT: begin
            loop_q <= loop_q + slv_index_t'(1);
            if (loop_q + slv_index_t'(1) < chol_size_q) begin
              state_q <= SEQ_CHOL_DIAG;
            end else if (chol_q == CHOL_RYY_PLAIN) begin
              chol_q  <= CHOL_RYY_LOADED;
              delta_q <= fp_scale(ryy0_q, -shift_t'(job_q.load_exp));
              loop_q  <= '0;
              state_q <= SEQ_CHOL_DIAG;
            end else if (chol_q == CHOL_RYY_LOADED) begin
              delay_q <= '0;
              state_q <= SEQ_DELAY_START;
            end else begin
              state_q <= SEQ_ITER_START;
            end
          end

          // Per delay
          SEQ_DELAY_START: begin
            attempt_q       <= '0;
            loop_q          <= '0;
            pass_q.matrix_g <= 1'b1;
            state_q         <= SEQ_Z_LOAD;
          end

          SEQ_Z_LOAD: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_LOAD_G;
            pass_q.row    <= loop_q;
            pass_q.delay  <= delay_q;
            return_q      <= SEQ_Z_ROW;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_Z_ROW: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_Z;
            return_q      <= SEQ_Z_NEXT;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_Z_NEXT: begin
            loop_q <= loop_q + slv_index_t'(1);
            if (loop_q + slv_index_t'(1) < taps) begin
              state_q <= SEQ_Z_LOAD;
            end else if (final_q) begin
              state_q <= SEQ_FINAL_U;
            end else begin
              loop_q  <= '0;
              state_q <= SEQ_RD_LOAD;
            end
          end

          SEQ_RD_LOAD: begin
            issue_start_q   <= 1'b1;
            pass_q.kind     <= PASS_LOAD_Z;
            pass_q.matrix_g <= 1'b0;
            pass_q.row      <= loop_q;
            return_q        <= SEQ_RD_ROW;
            state_q         <= SEQ_WAIT_PASS;
          end

          SEQ_RD_ROW: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_RDELTA;
            return_q      <= SEQ_RD_NEXT;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_RD_NEXT: begin
            loop_q <= loop_q + slv_index_t'(1);
            if (loop_q + slv_index_t'(1) < window) begin
              state_q <= SEQ_RD_LOAD;
            end else if (attempt_q == '0) begin
              state_q <= SEQ_MD_SUM;
            end else begin
              state_q <= SEQ_SHIFT;
            end
          end

          // Mean diagonal, from the copy R_delta left in the work vector
          SEQ_MD_SUM: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_SUM;
            return_q      <= SEQ_MD_DIV;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_MD_DIV: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= data_seq_dot;
            scalar_b_q     <= fp_from_count(window);
            return_q       <= SEQ_MD_TEST;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_MD_TEST: begin
            mean_diag_q <= scalar_q;
            state_q <= (fp_is_finite(
                scalar_q[FpWidth-2:0]
            ) && fp_positive(
                scalar_q
            )) ? SEQ_SHIFT : SEQ_DELAY_FAIL;
          end

          SEQ_SHIFT: begin
            chol_q      <= CHOL_RDELTA;
            chol_size_q <= window;
            delta_q     <= fp_scale(mean_diag_q, shift_exponent);
            sigma_q     <= fp_scale(mean_diag_q, shift_exponent);
            loop_q      <= '0;
            state_q     <= SEQ_CHOL_DIAG;
          end

          // Inverse iteration
          SEQ_ITER_START: begin
            b_start_q   <= 1'b1;
            iteration_q <= '0;
            loop_q      <= '0;
            state_q     <= SEQ_FWD;
          end

          SEQ_FWD: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_FWD;
            pass_q.row    <= loop_q;
            return_q      <= SEQ_FWD_NEXT;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_FWD_NEXT: begin
            if (loop_q + slv_index_t'(1) < window) begin
              loop_q  <= loop_q + slv_index_t'(1);
              state_q <= SEQ_FWD;
            end else begin
              state_q <= SEQ_BACK_V;
            end
          end

          // Back substitution, v_k = t_k r_k, then t_i -= H(k, i) v_k for i < k
          SEQ_BACK_V: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_MUL;
            scalar_a_q     <= data_seq_work;
            scalar_b_q     <= data_seq_rcp;
            return_q       <= SEQ_BACK_WRITE;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_BACK_WRITE: begin
            pass_q.broadcast <= scalar_q;
            if (loop_q != '0) begin
              issue_start_q <= 1'b1;
              pass_q.kind   <= PASS_BACK;
              pass_q.row    <= loop_q;
              return_q      <= SEQ_BACK_NEXT;
              state_q       <= SEQ_WAIT_PASS;
            end else begin
              state_q <= SEQ_BACK_NEXT;
            end
          end

          SEQ_BACK_NEXT: begin
            loop_q <= loop_q - slv_index_t'(1);
            if (loop_q != '0) begin
              state_q <= SEQ_BACK_V;
            end else if (final_q) begin
              taps_start_q <= 1'b1;
              state_q      <= SEQ_TAPS;
            end else begin
              state_q <= SEQ_NORM;
            end
          end

          SEQ_NORM: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_NORM;
            pass_q.size   <= window;
            return_q      <= SEQ_NORM_SQRT;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_NORM_SQRT: begin
            if (!fp_is_finite(data_seq_dot[FpWidth-2:0]) || !fp_positive(data_seq_dot)) begin
              state_q <= SEQ_DELAY_FAIL;
            end else begin
              scalar_valid_q <= 1'b1;
              scalar_op_q    <= SCALAR_SQRT;
              scalar_a_q     <= data_seq_dot;
              return_q       <= SEQ_NORM_RCP;
              state_q        <= SEQ_WAIT_SCALAR;
            end
          end

          SEQ_NORM_RCP: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= FpOne;
            scalar_b_q     <= scalar_q;
            return_q       <= SEQ_SCALE_B;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_SCALE_B: begin
            rn_q             <= scalar_q;
            b_keep_q         <= 1'b1;
            issue_start_q    <= 1'b1;
            pass_q.kind      <= PASS_SCALE_B;
            pass_q.broadcast <= scalar_q;
            return_q         <= SEQ_ITER_NEXT;
            state_q          <= SEQ_WAIT_PASS;
          end

          SEQ_ITER_NEXT: begin
            iteration_q <= iteration_q + SlvExpWidth'(1);
            loop_q      <= '0;
            state_q     <= last_iteration ? SEQ_AUTO : SEQ_FWD;
          end

          // MSE and residual
          SEQ_AUTO: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_AUTO;
            return_q      <= SEQ_XQ;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_XQ: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_XQ;
            return_q      <= SEQ_U;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_U: begin
            xq_q            <= data_seq_dot;
            issue_start_q   <= 1'b1;
            pass_q.kind     <= PASS_U;
            pass_q.use_best <= 1'b0;
            return_q        <= SEQ_ZQ;
            state_q         <= SEQ_WAIT_PASS;
          end

          SEQ_ZQ: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_NORM;
            pass_q.size   <= taps;
            return_q      <= SEQ_MU;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_MU: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_ADD;
            scalar_a_q     <= xq_q;
            scalar_b_q     <= {~data_seq_dot[FpWidth-1], data_seq_dot[FpWidth-2:0]};
            return_q       <= SEQ_TAU;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_TAU: begin
            mu_q <= scalar_q;
            if (!fp_is_finite(scalar_q[FpWidth-2:0])) begin
              state_q <= SEQ_DELAY_FAIL;
            end else begin
              scalar_valid_q <= 1'b1;
              scalar_op_q    <= SCALAR_ADD;
              scalar_a_q     <= sigma_q;
              scalar_b_q     <= scalar_q;
              return_q       <= SEQ_TAU_B;
              state_q        <= SEQ_WAIT_SCALAR;
            end
          end

          SEQ_TAU_B: begin
            issue_start_q    <= 1'b1;
            pass_q.kind      <= PASS_TAU_B;
            pass_q.broadcast <= scalar_q;
            return_q         <= SEQ_RESID;
            state_q          <= SEQ_WAIT_PASS;
          end

          SEQ_RESID: begin
            issue_start_q    <= 1'b1;
            pass_q.kind      <= PASS_RESID;
            pass_q.broadcast <= rn_q;
            return_q         <= SEQ_RHO_DOT;
            state_q          <= SEQ_WAIT_PASS;
          end

          SEQ_RHO_DOT: begin
            issue_start_q <= 1'b1;
            pass_q.kind   <= PASS_NORM;
            pass_q.size   <= window;
            return_q      <= SEQ_RHO_SQRT;
            state_q       <= SEQ_WAIT_PASS;
          end

          SEQ_RHO_SQRT: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_SQRT;
            scalar_a_q     <= data_seq_dot;
            return_q       <= SEQ_RHO_DIV;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_RHO_DIV: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= scalar_q;
            scalar_b_q     <= mean_diag_q;
            return_q       <= SEQ_BEST;
            state_q        <= SEQ_WAIT_SCALAR;
          end

          SEQ_BEST: begin
            if (better) begin
              have_best_q  <= 1'b1;
              best_delay_q <= delay_q;
              best_mu_q    <= mu_q;
              best_rho_q   <= scalar_q;
              b_best_q     <= 1'b1;
            end
            state_q <= SEQ_DELAY_NEXT;
          end

          SEQ_DELAY_FAIL: begin
            failed_q[delay_q] <= 1'b1;
            state_q           <= SEQ_DELAY_NEXT;
          end

          SEQ_DELAY_NEXT: begin
            delay_q <= delay_q + SlvDelayIndexWidth'(1);
            state_q <= last_delay ? SEQ_FINAL : SEQ_DELAY_START;
          end

          // Taps of the best delay
          SEQ_FINAL: begin
            result_q.failed <= failed_q;
            if (!have_best_q) begin
              result_q.status <= SLV_ALL_FAILED;
              state_q         <= SEQ_DONE;
            end else begin
              final_q         <= 1'b1;
              delay_q         <= best_delay_q;
              loop_q          <= '0;
              pass_q.matrix_g <= 1'b1;
              state_q         <= SEQ_Z_LOAD;
            end
          end

          SEQ_FINAL_U: begin
            issue_start_q   <= 1'b1;
            pass_q.kind     <= PASS_U;
            pass_q.use_best <= 1'b1;
            pass_q.matrix_g <= 1'b1;
            return_q        <= SEQ_BACK_V;
            loop_q          <= taps - slv_index_t'(1);
            state_q         <= SEQ_WAIT_PASS;
          end

          SEQ_TAPS: begin
            if (taps_seq_cond) begin
              result_q.status <= SLV_COND;
              result_q.failed <= '0;
              state_q         <= SEQ_DONE;
            end else if (taps_seq_commit) begin
              state_q <= SEQ_IDLE;
            end
          end

          SEQ_DONE: state_q <= SEQ_IDLE;

          SEQ_ABORT: begin
            if (abort_count_q == '0) begin
              state_q <= SEQ_DONE;
            end else begin
              abort_count_q <= abort_count_q - AbortWidth'(1);
            end
          end

          SEQ_WAIT_PASS: begin
            if (issue_seq_done) begin
              state_q <= return_q;
            end
          end

          SEQ_WAIT_SCALAR: begin
            if (lanes_seq_scalar_valid) begin
              scalar_q <= lanes_seq_scalar_result;
              state_q  <= return_q;
            end
          end

          default: state_q <= SEQ_IDLE;
        endcase

        if ((state_q == SEQ_IDLE) || (state_q == SEQ_DONE)) begin
          final_q <= 1'b0;
        end
      end
    end
  end

  assign seq_job = job_q;
  assign seq_issue_start = issue_start_q;
  assign seq_pass = pass_q;
  assign seq_lanes_scalar_valid = scalar_valid_q;
  assign seq_lanes_scalar_op = scalar_op_q;
  assign seq_lanes_scalar_a = scalar_a_q;
  assign seq_lanes_scalar_b = scalar_b_q;
  assign seq_cor_start = cor_start_q;
  assign seq_taps_start = taps_start_q;
  assign seq_data_b_start = b_start_q;
  assign seq_data_b_keep = b_keep_q;
  assign seq_data_b_best = b_best_q;

  // Element writes of a new reciprocal, or of v_k over t_k
  assign seq_data_write_rcp = (state_q == SEQ_CHOL_WRITE);
  assign seq_data_write_work = (state_q == SEQ_BACK_WRITE);
  assign seq_data_index = loop_q[SlvElemWidth-1:0];
  assign seq_data_value = scalar_q;

  // Result
  assign slv_ctl_done = (state_q == SEQ_DONE) || taps_done;
  assign engine_queue_done = slv_ctl_done;

  always_comb begin
    slv_ctl_result = result_q;
    if (taps_done) begin
      slv_ctl_result.status      = SLV_OK;
      slv_ctl_result.delay       = job_q.delay0 + SlvDelayWidth'(best_delay_q);
      slv_ctl_result.delay_index = best_delay_q;
      slv_ctl_result.mse         = best_mu_q;
      slv_ctl_result.failed      = failed_q;
      slv_ctl_result.residual    = best_rho_q;
      slv_ctl_result.tap_scale   = taps_seq_scale;
    end
  end

endmodule
