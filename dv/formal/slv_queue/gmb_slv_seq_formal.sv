// Proof harness for the solver sequencer, with the scalar steps, the passes,
// the lanes, the conversion and the tap writer cut off

module gmb_slv_seq_formal
  import gmb_slv_pkg::*;
#(
    parameter  int unsigned TAPS_MAX       = SlvTapsMax,
    parameter  int unsigned WINDOW_MAX     = SlvWindowMax,
    parameter  int unsigned DELAYS_MAX     = SlvDelaysMax,
    parameter  int unsigned ITERATIONS_MAX = (1 << SlvExpWidth) - 1,
    localparam int unsigned AbortBound     = 42,
    localparam int unsigned AgeWidth       = 6
) (
    input logic clk,
    input logic rst_n,

    input logic         queue_engine_valid,
    input gmb_slv_job_t queue_engine_job,
    input logic         queue_engine_aborted,
    input logic         queue_engine_abort,

    // Free answers of the cut-off units
    input logic issue_answer,
    input logic scalar_answer,
    input logic cor_answer,
    input logic taps_answer,
    input logic taps_seq_cond,

    // Free outcomes of the scalar tests
    input logic                          scalar_seq_pivot_ok,
    input logic                          scalar_seq_mean_ok,
    input logic                          scalar_seq_norm_ok,
    input logic                          scalar_seq_mu_ok,
    input logic                          scalar_seq_have_best,
    input logic [SlvDelayIndexWidth-1:0] scalar_seq_best_delay,
    input fp_t                           scalar_seq_value,
    input fp_t                           scalar_seq_rn
);

  logic                                     engine_queue_take;
  logic                                     engine_queue_done;
  gmb_slv_job_t                             seq_job;
  slv_scalar_job_t                          seq_scalar_job;
  logic                                     seq_kill;
  logic                                     seq_issue_start;
  slv_pass_t                                seq_pass;
  logic                                     issue_seq_done;
  logic                                     lanes_seq_scalar_valid;
  slv_seq_state_e                           seq_scalar_state;
  slv_chol_e                                seq_scalar_chol;
  slv_index_t                               seq_scalar_loop;
  logic                                     seq_scalar_chol_last;
  logic            [SlvDelayIndexWidth-1:0] seq_scalar_delay;
  logic            [                   1:0] seq_scalar_attempt;
  logic                                     seq_scalar_taps_done;
  logic                                     seq_data_write_work;
  logic                                     seq_data_write_rcp;
  logic            [      SlvElemWidth-1:0] seq_data_index;
  logic                                     seq_data_b_start;
  logic                                     seq_data_b_keep;
  logic                                     seq_cor_start;
  logic                                     cor_seq_done;
  logic                                     seq_taps_start;
  logic                                     taps_seq_commit;
  logic                                     slv_ctl_done;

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
      .taps_seq_commit       (taps_seq_commit),
      .slv_ctl_done          (slv_ctl_done)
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

  // Jobs at the reduced sizes
  always_comb begin
    if (queue_engine_valid) begin
      assume (queue_engine_job.taps != '0 && queue_engine_job.taps <= SlvTapsWidth'(TAPS_MAX));
      assume (queue_engine_job.window != '0
              && queue_engine_job.window <= SlvWindowWidth'(WINDOW_MAX));
      assume (queue_engine_job.delays != '0
              && queue_engine_job.delays <= SlvDelaysWidth'(DELAYS_MAX));
      assume (queue_engine_job.iterations != '0
              && queue_engine_job.iterations <= SlvExpWidth'(ITERATIONS_MAX));
    end
  end

  // Cut-off units answer at free times, and only while the sequencer waits
  assign issue_seq_done = (u_seq.state_q == SEQ_WAIT_PASS) && issue_answer;
  assign lanes_seq_scalar_valid = (u_seq.state_q == SEQ_WAIT_SCALAR) && scalar_answer;
  assign cor_seq_done = (u_seq.state_q == SEQ_CONVERT) && cor_answer;
  assign taps_seq_commit = (u_seq.state_q == SEQ_TAPS) && !taps_seq_cond && taps_answer;

  // The job in the engine and the age of its abort
  // Age of the job in the engine and of its abort
  logic                running_q;
  logic                killed_q;
  logic [AgeWidth-1:0] abort_age_q;
  logic                flag_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      killed_q    <= 1'b0;
      abort_age_q <= '0;
      flag_due_q  <= 1'b0;
    end else begin
      if (engine_queue_take) begin
        running_q <= 1'b1;
      end else if (engine_queue_done) begin
        running_q <= 1'b0;
      end
      if (seq_kill) begin
        killed_q    <= 1'b1;
        abort_age_q <= '0;
      end else if (engine_queue_done) begin
        killed_q <= 1'b0;
      end else if (killed_q && (abort_age_q != '1)) begin
        abort_age_q <= abort_age_q + 1'b1;
      end
      flag_due_q <= !seq_kill && (u_seq.state_q == SEQ_CHOL_DECIDE)
          && (u_seq.chol_q != CHOL_RDELTA) && !scalar_seq_pivot_ok;
    end
  end

  // Previous cycle of the sequencer
  logic                                    seen_q;
  slv_seq_state_e                          state_prev_q;
  slv_chol_e                               chol_prev_q;
  slv_index_t                              loop_prev_q;
  logic           [SlvDelayIndexWidth-1:0] delay_prev_q;
  logic           [       SlvExpWidth-1:0] iteration_prev_q;
  logic           [                   1:0] attempt_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q           <= 1'b0;
      state_prev_q     <= SEQ_IDLE;
      chol_prev_q      <= CHOL_RYY_PLAIN;
      loop_prev_q      <= '0;
      delay_prev_q     <= '0;
      iteration_prev_q <= '0;
      attempt_prev_q   <= '0;
    end else begin
      seen_q           <= !seq_kill;
      state_prev_q     <= u_seq.state_q;
      chol_prev_q      <= u_seq.chol_q;
      loop_prev_q      <= u_seq.loop_q;
      delay_prev_q     <= u_seq.delay_q;
      iteration_prev_q <= u_seq.iteration_q;
      attempt_prev_q   <= u_seq.attempt_q;
    end
  end

  // The step a wait returns to
  slv_seq_state_e step;
  slv_index_t     taps;
  slv_index_t     window;
  logic           chol_step;
  logic           per_delay;

  assign step = (u_seq.state_q inside {SEQ_WAIT_PASS, SEQ_WAIT_SCALAR}) ? u_seq.return_q
      : u_seq.state_q;
  assign taps = slv_index_t'(seq_job.taps);
  assign window = slv_index_t'(seq_job.window);
  assign chol_step = step inside {SEQ_CHOL_DIAG, SEQ_CHOL_D, SEQ_CHOL_P, SEQ_CHOL_TEST,
                                  SEQ_CHOL_DECIDE, SEQ_CHOL_RCP, SEQ_CHOL_WRITE, SEQ_CHOL_OFF,
                                  SEQ_CHOL_NEXT};
  assign per_delay = !u_seq.final_q
      && !(step inside {SEQ_IDLE, SEQ_CONVERT, SEQ_DONE, SEQ_ABORT, SEQ_FINAL, SEQ_FINAL_U,
                        SEQ_TAPS})
      && !(chol_step && (u_seq.chol_q != CHOL_RDELTA));

  always_comb begin
    if (rst_n && !first_cycle_q) begin
      // An aborted job ends within the drain
      a_abort_bound : assert (!killed_q || (abort_age_q < AgeWidth'(AbortBound)));
      // The drain counts down while the abort ages, which makes the bound inductive
      if (killed_q) begin
        a_abort_drain :
        assert (((u_seq.state_q == SEQ_ABORT)
            && (32'(abort_age_q) + 32'(u_seq.abort_count_q) == AbortBound - 2))
            || ((u_seq.state_q == SEQ_DONE) && (32'(abort_age_q) == AbortBound - 1)));
      end
      a_done_running : assert (!engine_queue_done || running_q);
      a_take_idle : assert (!engine_queue_take || !running_q);
      a_running_state : assert (running_q == (u_seq.state_q != SEQ_IDLE));

      // A pivot that fails on Ryy ends the job on the next cycle
      if (flag_due_q) begin
        a_singular_ends : assert (slv_ctl_done && (u_seq.state_q == SEQ_DONE));
      end

      // Progress: only IDLE, the abort drain and the four waits hold their
      // state, and every loop edge moves its counter one step towards its end
      if (seen_q && (state_prev_q == u_seq.state_q)) begin
        a_one_cycle_steps :
        assert (u_seq.state_q inside {SEQ_IDLE, SEQ_ABORT, SEQ_WAIT_PASS,
                                                          SEQ_WAIT_SCALAR, SEQ_CONVERT, SEQ_TAPS});
      end
      if (seen_q && (state_prev_q == SEQ_CHOL_NEXT) && (u_seq.state_q == SEQ_CHOL_DIAG)) begin
        a_chol_advance :
        assert ((u_seq.loop_q == loop_prev_q + 1'b1)
            || ((u_seq.loop_q == '0) && (chol_prev_q == CHOL_RYY_PLAIN)
                && (u_seq.chol_q == CHOL_RYY_LOADED)));
      end
      if (seen_q && (state_prev_q == SEQ_Z_NEXT) && (u_seq.state_q == SEQ_Z_LOAD)) begin
        a_z_advance : assert (u_seq.loop_q == loop_prev_q + 1'b1);
      end
      if (seen_q && (state_prev_q == SEQ_RD_NEXT) && (u_seq.state_q == SEQ_RD_LOAD)) begin
        a_rdelta_advance : assert (u_seq.loop_q == loop_prev_q + 1'b1);
      end
      if (seen_q && (state_prev_q == SEQ_FWD_NEXT) && (u_seq.state_q == SEQ_FWD)) begin
        a_forward_advance : assert (u_seq.loop_q == loop_prev_q + 1'b1);
      end
      if (seen_q && (state_prev_q == SEQ_BACK_NEXT) && (u_seq.state_q == SEQ_BACK_V)) begin
        a_back_advance : assert (u_seq.loop_q == loop_prev_q - 1'b1);
      end
      if (seen_q && (state_prev_q == SEQ_ITER_NEXT) && (u_seq.state_q == SEQ_FWD)) begin
        a_iteration_advance : assert (u_seq.iteration_q == iteration_prev_q + 1'b1);
      end
      if (seen_q && (state_prev_q == SEQ_DELAY_NEXT) && (u_seq.state_q == SEQ_DELAY_START)) begin
        a_delay_advance : assert (u_seq.delay_q == delay_prev_q + 1'b1);
      end
      if (seen_q && (state_prev_q == SEQ_CHOL_DECIDE) && (u_seq.state_q == SEQ_RD_LOAD)) begin
        a_retry_advance : assert (u_seq.attempt_q == attempt_prev_q + 1'b1);
      end

      a_state_kind : assert (u_seq.state_q <= SEQ_WAIT_SCALAR);
      a_return_kind : assert (u_seq.return_q < SEQ_DONE);
      if (u_seq.state_q inside {SEQ_WAIT_PASS, SEQ_WAIT_SCALAR}) begin
        a_wait_returns : assert (u_seq.return_q != SEQ_IDLE);
      end
      a_chol_kind : assert (u_seq.chol_q inside {CHOL_RYY_PLAIN, CHOL_RYY_LOADED, CHOL_RDELTA});

      if (running_q) begin
        a_job_sizes :
        assert (taps != '0 && taps <= slv_index_t'(TAPS_MAX) && window != '0
                              && window <= slv_index_t'(WINDOW_MAX) && seq_job.delays != '0
                              && seq_job.delays <= SlvDelaysWidth'(DELAYS_MAX)
                              && seq_job.iterations != '0
                              && seq_job.iterations <= SlvExpWidth'(ITERATIONS_MAX));
      end

      // Loop counters inside the counts of the job. A wait stands for the
      // step it returns to.
      if (chol_step) begin
        a_chol_size : assert (u_seq.chol_size_q == ((u_seq.chol_q == CHOL_RDELTA) ? window : taps));
        a_chol_column : assert (u_seq.loop_q < u_seq.chol_size_q);
      end
      if (step inside {SEQ_Z_LOAD, SEQ_Z_ROW, SEQ_Z_NEXT}) begin
        a_z_row : assert (u_seq.loop_q < taps);
      end
      if (step inside {SEQ_RD_LOAD, SEQ_RD_ROW, SEQ_RD_NEXT, SEQ_FWD, SEQ_FWD_NEXT}) begin
        a_window_row : assert (u_seq.loop_q < window);
      end
      if (step inside {SEQ_BACK_V, SEQ_BACK_WRITE, SEQ_BACK_NEXT}) begin
        a_back_row : assert (u_seq.loop_q < (u_seq.final_q ? taps : window));
      end
      if (per_delay) begin
        a_delay : assert (SlvDelaysWidth'(u_seq.delay_q) < seq_job.delays);
      end
      if (!u_seq.final_q && (step inside {SEQ_ITER_START, SEQ_FWD, SEQ_FWD_NEXT, SEQ_BACK_V,
                                          SEQ_BACK_WRITE, SEQ_BACK_NEXT, SEQ_NORM, SEQ_NORM_SQRT,
                                          SEQ_NORM_RCP, SEQ_SCALE_B, SEQ_ITER_NEXT})) begin
        a_iteration :
        assert ((u_seq.state_q == SEQ_ITER_START) || (u_seq.iteration_q < seq_job.iterations));
      end
      if (step inside {SEQ_FINAL_U, SEQ_TAPS}) begin
        a_final_flag : assert (u_seq.final_q);
      end
      if (u_seq.final_q) begin
        a_final_steps :
        assert (step inside {SEQ_IDLE, SEQ_Z_LOAD, SEQ_Z_ROW, SEQ_Z_NEXT, SEQ_FINAL_U,
                                             SEQ_BACK_V, SEQ_BACK_WRITE, SEQ_BACK_NEXT, SEQ_TAPS,
                                             SEQ_DONE, SEQ_ABORT});
      end
    end
  end

endmodule
