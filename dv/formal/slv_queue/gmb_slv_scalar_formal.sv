// Proof harness for the result of the solver's scalar steps, with every
// other unit cut off and the sequencer's state free

module gmb_slv_scalar_formal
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
    input logic                                     lanes_seq_scalar_valid,
    input fp_t                                      lanes_seq_scalar_result,
    input fp_t                                      data_seq_work,
    input fp_t                                      data_seq_rcp,
    input fp_t                                      data_seq_dot,
    input fp_t                                      data_seq_base,
    input logic                                     taps_seq_cond,
    input logic signed     [  SlvTapScaleWidth-1:0] taps_seq_scale
);

  logic                                     seq_lanes_scalar_valid;
  slv_scalar_e                              seq_lanes_scalar_op;
  fp_t                                      seq_lanes_scalar_a;
  fp_t                                      seq_lanes_scalar_b;
  fp_t                                      seq_data_value;
  logic                                     seq_data_b_best;
  logic                                     scalar_seq_pivot_ok;
  logic                                     scalar_seq_mean_ok;
  logic                                     scalar_seq_norm_ok;
  logic                                     scalar_seq_mu_ok;
  logic                                     scalar_seq_have_best;
  logic            [SlvDelayIndexWidth-1:0] scalar_seq_best_delay;
  fp_t                                      scalar_seq_value;
  fp_t                                      scalar_seq_rn;
  gmb_slv_result_t                          slv_ctl_result;

  gmb_slv_scalar u_scalar (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_queue_take      (engine_queue_take),
      .queue_engine_aborted   (queue_engine_aborted),
      .seq_scalar_state       (seq_scalar_state),
      .seq_scalar_chol        (seq_scalar_chol),
      .seq_scalar_loop        (seq_scalar_loop),
      .seq_scalar_chol_last   (seq_scalar_chol_last),
      .seq_scalar_delay       (seq_scalar_delay),
      .seq_scalar_attempt     (seq_scalar_attempt),
      .seq_scalar_job         (seq_scalar_job),
      .seq_kill               (seq_kill),
      .seq_scalar_taps_done   (seq_scalar_taps_done),
      .seq_lanes_scalar_valid (seq_lanes_scalar_valid),
      .seq_lanes_scalar_op    (seq_lanes_scalar_op),
      .seq_lanes_scalar_a     (seq_lanes_scalar_a),
      .seq_lanes_scalar_b     (seq_lanes_scalar_b),
      .lanes_seq_scalar_valid (lanes_seq_scalar_valid),
      .lanes_seq_scalar_result(lanes_seq_scalar_result),
      .data_seq_work          (data_seq_work),
      .data_seq_rcp           (data_seq_rcp),
      .data_seq_dot           (data_seq_dot),
      .data_seq_base          (data_seq_base),
      .seq_data_value         (seq_data_value),
      .seq_data_b_best        (seq_data_b_best),
      .scalar_seq_pivot_ok    (scalar_seq_pivot_ok),
      .scalar_seq_mean_ok     (scalar_seq_mean_ok),
      .scalar_seq_norm_ok     (scalar_seq_norm_ok),
      .scalar_seq_mu_ok       (scalar_seq_mu_ok),
      .scalar_seq_have_best   (scalar_seq_have_best),
      .scalar_seq_best_delay  (scalar_seq_best_delay),
      .scalar_seq_value       (scalar_seq_value),
      .scalar_seq_rn          (scalar_seq_rn),
      .taps_seq_cond          (taps_seq_cond),
      .taps_seq_scale         (taps_seq_scale),
      .slv_ctl_result         (slv_ctl_result)
  );

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // The sequencer ends a job on the cycle after a failed Ryy pivot, so that
  // cycle has no kill and no commit
  logic flag_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_due_q <= 1'b0;
    end else begin
      flag_due_q <= !seq_kill && (seq_scalar_state == SEQ_CHOL_DECIDE)
          && (seq_scalar_chol != CHOL_RDELTA) && !scalar_seq_pivot_ok;
    end
  end

  always_comb begin
    if (flag_due_q) begin
      assume (!seq_kill && !seq_scalar_taps_done);
    end
    if (rst_n && !first_cycle_q && flag_due_q) begin
      a_singular_flag : assert (slv_ctl_result.status == SLV_COND);
    end
  end

endmodule
