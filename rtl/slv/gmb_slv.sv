// Eigen-solver
//
// Jobs wait in the four-entry queue and run one at a time on a binary32
// engine of four multiply and four add lanes, a divider and a square root.
// The sequencer steps through the job as passes over the matrix RAM and the
// vectors, and the tap writer stages the winning taps and commits them in one
// pulse with the job's generation.

module gmb_slv
  import gmb_slv_pkg::*;
#(
    parameter int unsigned NUM_LINES = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic               ctl_slv_job_valid,
    output logic               slv_ctl_job_ready,
    input  gmb_slv_job_t       ctl_slv_job,
    output logic               slv_ctl_job_refused,
    input  logic         [3:0] ctl_slv_abort,

    output logic                       slv_cor_rd_valid,
    output logic [   SlvLineWidth-1:0] slv_cor_rd_line,
    output logic [SlvCorAddrWidth-1:0] slv_cor_rd_addr,
    input  logic [SlvCorDataWidth-1:0] cor_slv_rd_data,

    output logic                        slv_teq_tap_valid,
    output logic [    SlvLineWidth-1:0] slv_teq_tap_line,
    output logic [    SlvWordWidth-1:0] slv_teq_tap_index,
    output logic [SlvTapValueWidth-1:0] slv_teq_tap_value,
    output logic                        slv_teq_commit,
    output logic [    SlvLineWidth-1:0] slv_teq_commit_line,
    output logic [     SlvGenWidth-1:0] slv_teq_commit_gen,

    output logic            slv_ctl_done,
    output gmb_slv_result_t slv_ctl_result
);

  // Queue and sequencer
  logic                                     queue_engine_valid;
  gmb_slv_job_t                             queue_engine_job;
  logic                                     queue_engine_aborted;
  logic                                     engine_queue_take;
  logic                                     engine_queue_done;
  logic                                     queue_engine_abort;
  gmb_slv_job_t                             seq_job;
  logic                                     seq_kill;

  // Sequencer and scalar steps
  slv_scalar_job_t                          seq_scalar_job;
  slv_seq_state_e                           seq_scalar_state;
  slv_chol_e                                seq_scalar_chol;
  slv_index_t                               seq_scalar_loop;
  logic                                     seq_scalar_chol_last;
  logic            [SlvDelayIndexWidth-1:0] seq_scalar_delay;
  logic            [                   1:0] seq_scalar_attempt;
  logic                                     seq_scalar_taps_done;
  logic                                     scalar_seq_pivot_ok;
  logic                                     scalar_seq_mean_ok;
  logic                                     scalar_seq_norm_ok;
  logic                                     scalar_seq_mu_ok;
  logic                                     scalar_seq_have_best;
  logic            [SlvDelayIndexWidth-1:0] scalar_seq_best_delay;
  fp_t                                      scalar_seq_value;
  fp_t                                      scalar_seq_rn;

  // Passes and scalar operations
  logic                                     seq_issue_start;
  slv_pass_t                                seq_pass;
  logic                                     issue_seq_done;
  slv_issue_t                               issue_data_word_s0;
  logic                                     data_issue_stall;
  logic                                     seq_lanes_scalar_valid;
  slv_scalar_e                              seq_lanes_scalar_op;
  fp_t                                      seq_lanes_scalar_a;
  fp_t                                      seq_lanes_scalar_b;
  logic                                     lanes_seq_scalar_valid;
  fp_t                                      lanes_seq_scalar_result;

  // Lanes
  logic                                     data_lanes_valid_s2;
  fp_word_t                                 data_lanes_a_s2;
  fp_word_t                                 data_lanes_b_s2;
  slv_tag_t                                 data_lanes_tag_s2;
  logic            [      SlvWordWidth-1:0] lanes_data_x_word_s5;
  fp_word_t                                 data_lanes_x_s5;
  logic                                     lanes_data_product_valid_s6;
  fp_word_t                                 lanes_data_product_s6;
  slv_tag_t                                 lanes_data_tag_s6;
  logic                                     lanes_data_sum_valid_s10;
  fp_word_t                                 lanes_data_sum_s10;
  slv_tag_t                                 lanes_data_tag_s10;
  logic                                     lanes_data_dot_valid_s28;
  fp_t                                      lanes_data_dot_s28;
  slv_tag_t                                 lanes_data_tag_s28;

  // Sequencer access to the vectors
  logic                                     seq_data_write_work;
  logic                                     seq_data_write_rcp;
  logic            [      SlvElemWidth-1:0] seq_data_index;
  fp_t                                      seq_data_value;
  logic                                     seq_data_b_start;
  logic                                     seq_data_b_keep;
  logic                                     seq_data_b_best;
  fp_t                                      data_seq_work;
  fp_t                                      data_seq_rcp;
  fp_t                                      data_seq_dot;
  fp_t                                      data_seq_base;

  // Correlations and taps
  logic                                     seq_cor_start;
  logic                                     cor_seq_done;
  logic                                     cor_data_valid;
  slv_cor_target_e                          cor_data_target;
  slv_index_t                               cor_data_index;
  fp_t                                      cor_data_value;
  logic                                     seq_taps_start;
  logic                                     taps_seq_cond;
  logic signed     [  SlvTapScaleWidth-1:0] taps_seq_scale;
  logic            [      SlvWordWidth-1:0] taps_data_index;
  fp_t                                      data_taps_work;

  gmb_slv_queue #(
      .NUM_LINES(NUM_LINES)
  ) u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_slv_job_valid   (ctl_slv_job_valid),
      .slv_ctl_job_ready   (slv_ctl_job_ready),
      .ctl_slv_job         (ctl_slv_job),
      .slv_ctl_job_refused (slv_ctl_job_refused),
      .ctl_slv_abort       (ctl_slv_abort),
      .queue_engine_valid  (queue_engine_valid),
      .queue_engine_job    (queue_engine_job),
      .queue_engine_aborted(queue_engine_aborted),
      .engine_queue_take   (engine_queue_take),
      .engine_queue_done   (engine_queue_done),
      .queue_engine_abort  (queue_engine_abort)
  );

  gmb_slv_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .queue_engine_valid    (queue_engine_valid),
      .queue_engine_job      (queue_engine_job),
      .queue_engine_aborted  (queue_engine_aborted),
      .engine_queue_take     (engine_queue_take),
      .engine_queue_done     (engine_queue_done),
      .queue_engine_abort    (queue_engine_abort),
      .seq_job               (seq_job),
      .seq_scalar_job        (seq_scalar_job),
      .seq_kill              (seq_kill),
      .seq_issue_start       (seq_issue_start),
      .seq_pass              (seq_pass),
      .issue_seq_done        (issue_seq_done),
      .lanes_seq_scalar_valid(lanes_seq_scalar_valid),
      .seq_scalar_state      (seq_scalar_state),
      .seq_scalar_chol       (seq_scalar_chol),
      .seq_scalar_loop       (seq_scalar_loop),
      .seq_scalar_chol_last  (seq_scalar_chol_last),
      .seq_scalar_delay      (seq_scalar_delay),
      .seq_scalar_attempt    (seq_scalar_attempt),
      .seq_scalar_taps_done  (seq_scalar_taps_done),
      .scalar_seq_pivot_ok   (scalar_seq_pivot_ok),
      .scalar_seq_mean_ok    (scalar_seq_mean_ok),
      .scalar_seq_norm_ok    (scalar_seq_norm_ok),
      .scalar_seq_mu_ok      (scalar_seq_mu_ok),
      .scalar_seq_have_best  (scalar_seq_have_best),
      .scalar_seq_best_delay (scalar_seq_best_delay),
      .scalar_seq_value      (scalar_seq_value),
      .scalar_seq_rn         (scalar_seq_rn),
      .seq_data_write_work   (seq_data_write_work),
      .seq_data_write_rcp    (seq_data_write_rcp),
      .seq_data_index        (seq_data_index),
      .seq_data_b_start      (seq_data_b_start),
      .seq_data_b_keep       (seq_data_b_keep),
      .seq_cor_start         (seq_cor_start),
      .cor_seq_done          (cor_seq_done),
      .seq_taps_start        (seq_taps_start),
      .taps_seq_cond         (taps_seq_cond),
      .taps_seq_commit       (slv_teq_commit),
      .slv_ctl_done          (slv_ctl_done)
  );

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

  gmb_slv_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_issue_start   (seq_issue_start),
      .seq_issue_pass    (seq_pass),
      .job_taps          (seq_job.taps),
      .job_window        (seq_job.window),
      .seq_issue_kill    (seq_kill),
      .data_issue_stall  (data_issue_stall),
      .issue_seq_done    (issue_seq_done),
      .issue_data_word_s0(issue_data_word_s0)
  );

  gmb_slv_data u_data (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_data_pass              (seq_pass),
      .issue_data_word_s0         (issue_data_word_s0),
      .data_issue_stall           (data_issue_stall),
      .data_lanes_valid_s2        (data_lanes_valid_s2),
      .data_lanes_a_s2            (data_lanes_a_s2),
      .data_lanes_b_s2            (data_lanes_b_s2),
      .data_lanes_tag_s2          (data_lanes_tag_s2),
      .lanes_data_x_word_s5       (lanes_data_x_word_s5),
      .data_lanes_x_s5            (data_lanes_x_s5),
      .lanes_data_product_valid_s6(lanes_data_product_valid_s6),
      .lanes_data_product_s6      (lanes_data_product_s6),
      .lanes_data_tag_s6          (lanes_data_tag_s6),
      .lanes_data_sum_valid_s10   (lanes_data_sum_valid_s10),
      .lanes_data_sum_s10         (lanes_data_sum_s10),
      .lanes_data_tag_s10         (lanes_data_tag_s10),
      .lanes_data_dot_valid_s28   (lanes_data_dot_valid_s28),
      .lanes_data_dot_s28         (lanes_data_dot_s28),
      .lanes_data_tag_s28         (lanes_data_tag_s28),
      .cor_data_valid             (cor_data_valid),
      .cor_data_target            (cor_data_target),
      .cor_data_index             (cor_data_index),
      .cor_data_value             (cor_data_value),
      .seq_data_write_work        (seq_data_write_work),
      .seq_data_write_rcp         (seq_data_write_rcp),
      .seq_data_index             (seq_data_index),
      .seq_data_value             (seq_data_value),
      .seq_data_b_start           (seq_data_b_start),
      .seq_data_b_keep            (seq_data_b_keep),
      .seq_data_b_best            (seq_data_b_best),
      .data_seq_work              (data_seq_work),
      .data_seq_rcp               (data_seq_rcp),
      .data_seq_dot               (data_seq_dot),
      .data_seq_base              (data_seq_base),
      .taps_data_index            (taps_data_index),
      .data_taps_work             (data_taps_work)
  );

  gmb_slv_lanes u_lanes (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .pass_kind                  (seq_pass.kind),
      .data_lanes_valid_s2        (data_lanes_valid_s2),
      .data_lanes_a_s2            (data_lanes_a_s2),
      .data_lanes_b_s2            (data_lanes_b_s2),
      .data_lanes_tag_s2          (data_lanes_tag_s2),
      .lanes_data_x_word_s5       (lanes_data_x_word_s5),
      .data_lanes_x_s5            (data_lanes_x_s5),
      .seq_lanes_scalar_valid     (seq_lanes_scalar_valid),
      .seq_lanes_scalar_op        (seq_lanes_scalar_op),
      .seq_lanes_scalar_a         (seq_lanes_scalar_a),
      .seq_lanes_scalar_b         (seq_lanes_scalar_b),
      .lanes_seq_scalar_valid     (lanes_seq_scalar_valid),
      .lanes_seq_scalar_result    (lanes_seq_scalar_result),
      .lanes_data_product_valid_s6(lanes_data_product_valid_s6),
      .lanes_data_product_s6      (lanes_data_product_s6),
      .lanes_data_tag_s6          (lanes_data_tag_s6),
      .lanes_data_sum_valid_s10   (lanes_data_sum_valid_s10),
      .lanes_data_sum_s10         (lanes_data_sum_s10),
      .lanes_data_tag_s10         (lanes_data_tag_s10),
      .lanes_data_dot_valid_s28   (lanes_data_dot_valid_s28),
      .lanes_data_dot_s28         (lanes_data_dot_s28),
      .lanes_data_tag_s28         (lanes_data_tag_s28)
  );

  gmb_slv_cor u_cor (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_cor_start   (seq_cor_start),
      .seq_cor_kill    (seq_kill),
      .seq_cor_job     (seq_job),
      .slv_cor_rd_valid(slv_cor_rd_valid),
      .slv_cor_rd_line (slv_cor_rd_line),
      .slv_cor_rd_addr (slv_cor_rd_addr),
      .cor_slv_rd_data (cor_slv_rd_data),
      .cor_data_valid  (cor_data_valid),
      .cor_data_target (cor_data_target),
      .cor_data_index  (cor_data_index),
      .cor_data_value  (cor_data_value),
      .cor_seq_done    (cor_seq_done)
  );

  gmb_slv_taps u_taps (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_taps_start     (seq_taps_start),
      .seq_taps_kill      (seq_kill),
      .job_taps           (seq_job.taps),
      .job_line           (seq_job.line),
      .job_gen            (seq_job.gen),
      .taps_data_index    (taps_data_index),
      .data_taps_work     (data_taps_work),
      .taps_seq_cond      (taps_seq_cond),
      .taps_seq_scale     (taps_seq_scale),
      .slv_teq_tap_valid  (slv_teq_tap_valid),
      .slv_teq_tap_line   (slv_teq_tap_line),
      .slv_teq_tap_index  (slv_teq_tap_index),
      .slv_teq_tap_value  (slv_teq_tap_value),
      .slv_teq_commit     (slv_teq_commit),
      .slv_teq_commit_line(slv_teq_commit_line),
      .slv_teq_commit_gen (slv_teq_commit_gen)
  );

endmodule
