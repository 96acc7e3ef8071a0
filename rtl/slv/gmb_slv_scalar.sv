// Solver scalar steps
//
// Holds the operands of every scalar operation that the sequencer runs on the
// post units, the divider and the square root, and the values those steps
// keep: the diagonal loading, the pivot floor, the mean diagonal, the shift,
// rn, xq and mu. It also tracks the best delay and builds the job's result.
// The sequencer's state tells it which step is running, and it answers with
// the outcome of each test.

module gmb_slv_scalar
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     engine_queue_take,
    input logic                                     queue_engine_aborted,
    input slv_seq_state_e                           seq_scalar_state,
    input slv_chol_e                                seq_scalar_chol,
    input slv_index_t                               seq_scalar_loop,
    input logic                                     seq_scalar_chol_last,
    input logic            [SlvDelayIndexWidth-1:0] seq_scalar_delay,
    input logic            [                   1:0] seq_scalar_attempt,
    input slv_scalar_job_t                          seq_scalar_job,
    input logic                                     seq_kill,
    input logic                                     seq_scalar_taps_done,

    output logic        seq_lanes_scalar_valid,
    output slv_scalar_e seq_lanes_scalar_op,
    output fp_t         seq_lanes_scalar_a,
    output fp_t         seq_lanes_scalar_b,
    input  logic        lanes_seq_scalar_valid,
    input  fp_t         lanes_seq_scalar_result,

    input fp_t data_seq_work,
    input fp_t data_seq_rcp,
    input fp_t data_seq_dot,
    input fp_t data_seq_base,

    output fp_t  seq_data_value,
    output logic seq_data_b_best,

    output logic scalar_seq_pivot_ok,
    output logic scalar_seq_mean_ok,
    output logic scalar_seq_norm_ok,
    output logic scalar_seq_mu_ok,
    output logic scalar_seq_have_best,
    output logic [SlvDelayIndexWidth-1:0] scalar_seq_best_delay,
    output fp_t scalar_seq_value,
    output fp_t scalar_seq_rn,

    input logic                               taps_seq_cond,
    input logic signed [SlvTapScaleWidth-1:0] taps_seq_scale,

    output gmb_slv_result_t slv_ctl_result
);

  typedef logic signed [FpExpCalcWidth-1:0] shift_t;

  logic                                     scalar_valid_q;
  slv_scalar_e                              scalar_op_q;
  fp_t                                      scalar_a_q;
  fp_t                                      scalar_b_q;
  fp_t                                      scalar_q;
  logic                                     b_best_q;

  // Kept values
  fp_t                                      delta_q;
  fp_t                                      ryy0_q;
  fp_t                                      pivot_floor_q;
  logic                                     pivot_ok_q;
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

  logic                                     pivot_ok;
  logic                                     better;
  shift_t                                   shift_exponent;
  fp_t                                      dot_negated;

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

  assign better = !have_best_q || fp_less(mu_q, best_mu_q);
  assign shift_exponent = shift_t'(seq_scalar_attempt) * shift_t'(SlvShiftStepExp)
      - shift_t'(seq_scalar_job.shift_exp);
  assign dot_negated = {~data_seq_dot[FpWidth-1], data_seq_dot[FpWidth-2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scalar_valid_q <= 1'b0;
      scalar_op_q    <= SCALAR_ADD;
      scalar_a_q     <= '0;
      scalar_b_q     <= '0;
      scalar_q       <= '0;
      b_best_q       <= 1'b0;
      delta_q        <= '0;
      ryy0_q         <= '0;
      pivot_floor_q  <= '0;
      pivot_ok_q     <= 1'b0;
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
      scalar_valid_q <= 1'b0;
      b_best_q       <= 1'b0;
      pivot_ok_q     <= pivot_ok;

      if (seq_kill) begin
        result_q        <= '0;
        result_q.status <= SLV_ABORTED;
      end else begin
        case (seq_scalar_state)
          SEQ_IDLE: begin
            if (engine_queue_take) begin
              result_q    <= '0;
              have_best_q <= 1'b0;
              failed_q    <= '0;
              if (queue_engine_aborted) begin
                result_q.status <= SLV_ABORTED;
              end
            end
          end

          SEQ_CONVERT: delta_q <= FpPosZero;

          // Cholesky column
          SEQ_CHOL_D: begin
            if ((seq_scalar_chol == CHOL_RYY_PLAIN) && (seq_scalar_loop == '0)) begin
              ryy0_q <= data_seq_base;
            end
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_ADD;
            scalar_a_q     <= data_seq_base;
            scalar_b_q     <= delta_q;
          end

          SEQ_CHOL_P: begin
            pivot_floor_q  <= fp_scale(scalar_q, -shift_t'(seq_scalar_job.pivot_exp));
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_ADD;
            scalar_a_q     <= scalar_q;
            scalar_b_q     <= dot_negated;
          end

          SEQ_CHOL_DECIDE: begin
            if (!pivot_ok_q) begin
              if (seq_scalar_chol != CHOL_RDELTA) begin
                result_q.status <= SLV_COND;
              end
            end else begin
              scalar_valid_q <= 1'b1;
              scalar_op_q    <= SCALAR_SQRT;
              scalar_a_q     <= scalar_q;
            end
          end

          SEQ_CHOL_RCP, SEQ_NORM_RCP: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= FpOne;
            scalar_b_q     <= scalar_q;
          end

          SEQ_CHOL_NEXT: begin
            if (seq_scalar_chol_last && (seq_scalar_chol == CHOL_RYY_PLAIN)) begin
              delta_q <= fp_scale(ryy0_q, -shift_t'(seq_scalar_job.load_exp));
            end
          end

          // Mean diagonal and shift
          SEQ_MD_DIV: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= data_seq_dot;
            scalar_b_q     <= fp_from_count(slv_index_t'(seq_scalar_job.window));
          end

          SEQ_MD_TEST: begin
            mean_diag_q <= scalar_q;
          end

          SEQ_SHIFT: begin
            delta_q <= fp_scale(mean_diag_q, shift_exponent);
            sigma_q <= fp_scale(mean_diag_q, shift_exponent);
          end

          // Iteration
          SEQ_BACK_V: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_MUL;
            scalar_a_q     <= data_seq_work;
            scalar_b_q     <= data_seq_rcp;
          end

          SEQ_NORM_SQRT: begin
            if (scalar_seq_norm_ok) begin
              scalar_valid_q <= 1'b1;
              scalar_op_q    <= SCALAR_SQRT;
              scalar_a_q     <= data_seq_dot;
            end
          end

          SEQ_SCALE_B: rn_q <= scalar_q;

          // MSE and residual
          SEQ_U: xq_q <= data_seq_dot;

          SEQ_MU: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_ADD;
            scalar_a_q     <= xq_q;
            scalar_b_q     <= dot_negated;
          end

          SEQ_TAU: begin
            mu_q <= scalar_q;
            if (scalar_seq_mu_ok) begin
              scalar_valid_q <= 1'b1;
              scalar_op_q    <= SCALAR_ADD;
              scalar_a_q     <= sigma_q;
              scalar_b_q     <= scalar_q;
            end
          end

          SEQ_RHO_SQRT: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_SQRT;
            scalar_a_q     <= data_seq_dot;
          end

          SEQ_RHO_DIV: begin
            scalar_valid_q <= 1'b1;
            scalar_op_q    <= SCALAR_DIV;
            scalar_a_q     <= scalar_q;
            scalar_b_q     <= mean_diag_q;
          end

          // Best delay
          SEQ_BEST: begin
            if (better) begin
              have_best_q  <= 1'b1;
              best_delay_q <= seq_scalar_delay;
              best_mu_q    <= mu_q;
              best_rho_q   <= scalar_q;
              b_best_q     <= 1'b1;
            end
          end

          SEQ_DELAY_FAIL: failed_q[seq_scalar_delay] <= 1'b1;

          SEQ_FINAL: begin
            result_q.failed <= failed_q;
            if (!have_best_q) begin
              result_q.status <= SLV_ALL_FAILED;
            end
          end

          SEQ_TAPS: begin
            if (taps_seq_cond) begin
              result_q.status <= SLV_COND;
              result_q.failed <= '0;
            end
          end

          SEQ_WAIT_SCALAR: begin
            if (lanes_seq_scalar_valid) begin
              scalar_q <= lanes_seq_scalar_result;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // Tests the sequencer branches on
  assign scalar_seq_pivot_ok = pivot_ok_q;
  assign scalar_seq_mean_ok = fp_is_finite(scalar_q[FpWidth-2:0]) && fp_positive(scalar_q);
  assign scalar_seq_norm_ok = fp_is_finite(data_seq_dot[FpWidth-2:0]) && fp_positive(data_seq_dot);
  assign scalar_seq_mu_ok = fp_is_finite(scalar_q[FpWidth-2:0]);
  assign scalar_seq_have_best = have_best_q;
  assign scalar_seq_best_delay = best_delay_q;
  assign scalar_seq_value = scalar_q;
  assign scalar_seq_rn = rn_q;

  assign seq_lanes_scalar_valid = scalar_valid_q;
  assign seq_lanes_scalar_op = scalar_op_q;
  assign seq_lanes_scalar_a = scalar_a_q;
  assign seq_lanes_scalar_b = scalar_b_q;
  assign seq_data_value = scalar_q;
  assign seq_data_b_best = b_best_q;

  // Result
  // The line and generation are those of the job register, which the queue
  // loads on the same edge as the result is cleared.
  always_comb begin
    slv_ctl_result      = result_q;
    slv_ctl_result.line = seq_scalar_job.line;
    slv_ctl_result.gen  = seq_scalar_job.gen;
    if (seq_scalar_taps_done) begin
      slv_ctl_result.status      = SLV_OK;
      slv_ctl_result.delay       = seq_scalar_job.delay0 + SlvDelayWidth'(best_delay_q);
      slv_ctl_result.delay_index = best_delay_q;
      slv_ctl_result.mse         = best_mu_q;
      slv_ctl_result.failed      = failed_q;
      slv_ctl_result.residual    = best_rho_q;
      slv_ctl_result.tap_scale   = taps_seq_scale;
    end
  end

endmodule
