// Solver sequencer
//
// Runs one job at a time: conversion, the two Ryy factorizations, then for
// each delay Z, R_delta, its shifted factorization with up to three retries,
// the inverse iterations and the MSE, and last the taps of the best delay.
// Every step is a pass of the issue unit or a scalar operation on the lanes,
// and we wait for each to finish, so all loop counts come from the job alone.
// The scalar unit beside us holds the operands and kept values of the scalar
// steps and answers each test we branch on.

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

    output gmb_slv_job_t    seq_job,
    output slv_scalar_job_t seq_scalar_job,
    output logic            seq_kill,

    output logic      seq_issue_start,
    output slv_pass_t seq_pass,
    input  logic      issue_seq_done,

    input logic lanes_seq_scalar_valid,

    output slv_seq_state_e                          seq_scalar_state,
    output slv_chol_e                               seq_scalar_chol,
    output slv_index_t                              seq_scalar_loop,
    output logic                                    seq_scalar_chol_last,
    output logic           [SlvDelayIndexWidth-1:0] seq_scalar_delay,
    output logic           [                   1:0] seq_scalar_attempt,
    output logic                                    seq_scalar_taps_done,
    input  logic                                    scalar_seq_pivot_ok,
    input  logic                                    scalar_seq_mean_ok,
    input  logic                                    scalar_seq_norm_ok,
    input  logic                                    scalar_seq_mu_ok,
    input  logic                                    scalar_seq_have_best,
    input  logic           [SlvDelayIndexWidth-1:0] scalar_seq_best_delay,
    input  fp_t                                     scalar_seq_value,
    input  fp_t                                     scalar_seq_rn,

    output logic                    seq_data_write_work,
    output logic                    seq_data_write_rcp,
    output logic [SlvElemWidth-1:0] seq_data_index,
    output logic                    seq_data_b_start,
    output logic                    seq_data_b_keep,

    output logic seq_cor_start,
    input  logic cor_seq_done,

    output logic seq_taps_start,
    input  logic taps_seq_cond,
    input  logic taps_seq_commit,

    output logic slv_ctl_done
);

  localparam int unsigned AbortWidth = 6;
  localparam logic [AbortWidth-1:0] AbortDrain = 6'd40;

  slv_seq_state_e                          state_q;
  slv_seq_state_e                          return_q;
  gmb_slv_job_t                            job_q;
  slv_pass_t                               pass_q;
  logic                                    issue_start_q;
  logic                                    cor_start_q;
  logic                                    taps_start_q;
  logic                                    b_start_q;
  logic                                    b_keep_q;
  logic           [        AbortWidth-1:0] abort_count_q;

  // Loops
  slv_chol_e                               chol_q;
  slv_index_t                              loop_q;
  slv_index_t                              chol_size_q;
  logic           [SlvDelayIndexWidth-1:0] delay_q;
  logic           [       SlvExpWidth-1:0] iteration_q;
  logic           [                   1:0] attempt_q;
  logic                                    final_q;

  logic                                    busy;
  logic                                    taps_done;
  slv_index_t                              window;
  slv_index_t                              taps;
  logic                                    chol_more;
  logic                                    last_delay;
  logic                                    last_iteration;

  assign window = slv_index_t'(job_q.window);
  assign taps = slv_index_t'(job_q.taps);
  assign busy = (state_q != SEQ_IDLE) && (state_q != SEQ_ABORT) && (state_q != SEQ_DONE);
  assign taps_done = (state_q == SEQ_TAPS) && taps_seq_commit;
  assign seq_kill = busy && queue_engine_abort && !taps_done;
  assign engine_queue_take = (state_q == SEQ_IDLE) && queue_engine_valid;

  assign chol_more = (loop_q + slv_index_t'(1) < chol_size_q);
  assign last_delay = (delay_q == SlvDelayIndexWidth'(job_q.delays - SlvDelaysWidth'(1)));
  assign last_iteration = (iteration_q == job_q.iterations - SlvExpWidth'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SEQ_IDLE;
      return_q      <= SEQ_IDLE;
      job_q         <= '0;
      pass_q        <= '0;
      issue_start_q <= 1'b0;
      cor_start_q   <= 1'b0;
      taps_start_q  <= 1'b0;
      b_start_q     <= 1'b0;
      b_keep_q      <= 1'b0;
      abort_count_q <= '0;
      chol_q        <= CHOL_RYY_PLAIN;
      loop_q        <= '0;
      chol_size_q   <= '0;
      delay_q       <= '0;
      iteration_q   <= '0;
      attempt_q     <= '0;
      final_q       <= 1'b0;
    end else begin
      issue_start_q <= 1'b0;
      cor_start_q   <= 1'b0;
      taps_start_q  <= 1'b0;
      b_start_q     <= 1'b0;
      b_keep_q      <= 1'b0;

      if (seq_kill) begin
        state_q       <= SEQ_ABORT;
        abort_count_q <= AbortDrain;
      end else begin
        case (state_q)
          SEQ_IDLE: begin
            if (queue_engine_valid) begin
              job_q <= queue_engine_job;
              if (queue_engine_aborted) begin
                state_q <= SEQ_DONE;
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
            return_q <= SEQ_CHOL_P;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_CHOL_P: begin
            return_q <= SEQ_CHOL_TEST;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_CHOL_TEST: state_q <= SEQ_CHOL_DECIDE;

          SEQ_CHOL_DECIDE: begin
            if (!scalar_seq_pivot_ok) begin
              if (chol_q != CHOL_RDELTA) begin
                state_q <= SEQ_DONE;
              end else if (attempt_q != 2'(SlvAttempts - 1)) begin
                attempt_q <= attempt_q + 2'd1;
                loop_q    <= '0;
                state_q   <= SEQ_RD_LOAD;
              end else begin
                state_q <= SEQ_DELAY_FAIL;
              end
            end else begin
              return_q <= SEQ_CHOL_RCP;
              state_q  <= SEQ_WAIT_SCALAR;
            end
          end

          SEQ_CHOL_RCP: begin
            return_q <= SEQ_CHOL_WRITE;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_CHOL_WRITE: state_q <= SEQ_CHOL_OFF;

          SEQ_CHOL_OFF: begin
            if (chol_more) begin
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
            if (chol_more) begin
              state_q <= SEQ_CHOL_DIAG;
            end else if (chol_q == CHOL_RYY_PLAIN) begin
              chol_q  <= CHOL_RYY_LOADED;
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
            return_q <= SEQ_MD_TEST;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_MD_TEST: state_q <= scalar_seq_mean_ok ? SEQ_SHIFT : SEQ_DELAY_FAIL;

          SEQ_SHIFT: begin
            chol_q      <= CHOL_RDELTA;
            chol_size_q <= window;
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
            return_q <= SEQ_BACK_WRITE;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_BACK_WRITE: begin
            pass_q.broadcast <= scalar_seq_value;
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
            if (!scalar_seq_norm_ok) begin
              state_q <= SEQ_DELAY_FAIL;
            end else begin
              return_q <= SEQ_NORM_RCP;
              state_q  <= SEQ_WAIT_SCALAR;
            end
          end

          SEQ_NORM_RCP: begin
            return_q <= SEQ_SCALE_B;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_SCALE_B: begin
            b_keep_q         <= 1'b1;
            issue_start_q    <= 1'b1;
            pass_q.kind      <= PASS_SCALE_B;
            pass_q.broadcast <= scalar_seq_value;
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
            return_q <= SEQ_TAU;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_TAU: begin
            if (!scalar_seq_mu_ok) begin
              state_q <= SEQ_DELAY_FAIL;
            end else begin
              return_q <= SEQ_TAU_B;
              state_q  <= SEQ_WAIT_SCALAR;
            end
          end

          SEQ_TAU_B: begin
            issue_start_q    <= 1'b1;
            pass_q.kind      <= PASS_TAU_B;
            pass_q.broadcast <= scalar_seq_value;
            return_q         <= SEQ_RESID;
            state_q          <= SEQ_WAIT_PASS;
          end

          SEQ_RESID: begin
            issue_start_q    <= 1'b1;
            pass_q.kind      <= PASS_RESID;
            pass_q.broadcast <= scalar_seq_rn;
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
            return_q <= SEQ_RHO_DIV;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_RHO_DIV: begin
            return_q <= SEQ_BEST;
            state_q  <= SEQ_WAIT_SCALAR;
          end

          SEQ_BEST, SEQ_DELAY_FAIL: state_q <= SEQ_DELAY_NEXT;

          SEQ_DELAY_NEXT: begin
            delay_q <= delay_q + SlvDelayIndexWidth'(1);
            state_q <= last_delay ? SEQ_FINAL : SEQ_DELAY_START;
          end

          // Taps of the best delay
          SEQ_FINAL: begin
            if (!scalar_seq_have_best) begin
              state_q <= SEQ_DONE;
            end else begin
              final_q         <= 1'b1;
              delay_q         <= scalar_seq_best_delay;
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
              state_q <= SEQ_DONE;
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
              state_q <= return_q;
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
  assign seq_cor_start = cor_start_q;
  assign seq_taps_start = taps_start_q;
  assign seq_data_b_start = b_start_q;
  assign seq_data_b_keep = b_keep_q;

  assign seq_scalar_job.line = job_q.line;
  assign seq_scalar_job.gen = job_q.gen;
  assign seq_scalar_job.window = job_q.window;
  assign seq_scalar_job.delay0 = job_q.delay0;
  assign seq_scalar_job.load_exp = job_q.load_exp;
  assign seq_scalar_job.shift_exp = job_q.shift_exp;
  assign seq_scalar_job.pivot_exp = job_q.pivot_exp;
  assign seq_scalar_state = state_q;
  assign seq_scalar_chol = chol_q;
  assign seq_scalar_loop = loop_q;
  assign seq_scalar_chol_last = !chol_more;
  assign seq_scalar_delay = delay_q;
  assign seq_scalar_attempt = attempt_q;
  assign seq_scalar_taps_done = taps_done;

  // Element writes of a new reciprocal, or of v_k over t_k
  assign seq_data_write_rcp = (state_q == SEQ_CHOL_WRITE);
  assign seq_data_write_work = (state_q == SEQ_BACK_WRITE);
  assign seq_data_index = loop_q[SlvElemWidth-1:0];

  assign slv_ctl_done = (state_q == SEQ_DONE) || taps_done;
  assign engine_queue_done = slv_ctl_done;

endmodule
