// Checker for the solver's queue, loop bounds, progress and tap commits

module gmb_slv_chk
  import gmb_slv_pkg::*;
#(
    parameter  int unsigned NUM_LINES     = 4,
    localparam int unsigned Depth         = SlvQueueDepth,
    localparam int unsigned CountWidth    = $clog2(Depth + 1),
    localparam int unsigned JobWidth      = $bits(gmb_slv_job_t),
    localparam int unsigned EntryWidth    = JobWidth + 1,
    localparam int unsigned TapCountWidth = $clog2(SlvTapsMax + 1),
    localparam int unsigned AbortCycles   = 42
) (
    input logic clk,
    input logic rst_n,

    // Queue
    input logic                                ctl_slv_job_valid,
    input logic                                slv_ctl_job_ready,
    input logic         [    SlvLineWidth-1:0] ctl_slv_job_line,
    input gmb_slv_job_t                        ctl_slv_job,
    input logic                                slv_ctl_job_refused,
    input logic                                push,
    input logic                                pop,
    input logic                                queue_engine_valid,
    input gmb_slv_job_t                        queue_engine_job,
    input logic                                queue_engine_abort,
    input logic                                engine_queue_done,
    input logic                                running_q,
    input logic         [    SlvLineWidth-1:0] running_line_q,
    input logic         [      CountWidth-1:0] count_q,
    input logic         [Depth*EntryWidth-1:0] entry_bits,

    // Sequencer loops
    input slv_seq_state_e                          seq_state,
    input slv_seq_state_e                          seq_return,
    input slv_chol_e                               seq_chol,
    input logic           [                   1:0] seq_attempt,
    input logic                                    seq_kill,
    input logic                                    seq_pivot_ok,
    input gmb_slv_job_t                            seq_job,
    input slv_index_t                              seq_loop,
    input slv_index_t                              seq_chol_size,
    input logic           [SlvDelayIndexWidth-1:0] seq_delay,
    input logic           [       SlvExpWidth-1:0] seq_iteration,
    input logic                                    seq_final,

    // Issue loops
    input logic                         issue_active,
    input logic                         issue_ring,
    input slv_index_t                   issue_word,
    input logic       [SlvIndexWidth:0] issue_words,
    input slv_index_t                   issue_group,
    input logic       [SlvIndexWidth:0] issue_dot_end,

    // Taps and results
    input logic                               slv_teq_tap_valid,
    input logic            [SlvLineWidth-1:0] slv_teq_tap_line,
    input logic            [SlvWordWidth-1:0] slv_teq_tap_index,
    input logic                               slv_teq_commit,
    input logic            [SlvLineWidth-1:0] slv_teq_commit_line,
    input logic            [ SlvGenWidth-1:0] slv_teq_commit_gen,
    input logic                               slv_ctl_done,
    input gmb_slv_result_t                    slv_ctl_result
);

  // Each entry is an aborted flag above the job
  gmb_slv_job_t [Depth-1:0] entry_jobs;

  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      entry_jobs[index] = entry_bits[index*EntryWidth+:JobWidth];
    end
  end

  function automatic bit lines_distinct();
    for (int first = 0; first < Depth; first++) begin
      for (int second = first + 1; second < Depth; second++) begin
        if ((CountWidth'(second) < count_q)
            && (entry_jobs[first].line == entry_jobs[second].line)) begin
          return 1'b0;
        end
      end
      if ((CountWidth'(first) < count_q) && running_q
          && (entry_jobs[first].line == running_line_q)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Jobs in arrival order, as the queue should hold them
  gmb_slv_job_t [Depth-1:0] order_q;
  logic [CountWidth-1:0] order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        if (pop && (index < Depth - 1)) begin
          order_q[index] <= order_q[index+1];
        end
      end
      if (push) begin
        order_q[order_count_q-CountWidth'(pop)] <= ctl_slv_job;
      end
      order_count_q <= order_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // The step that a wait returns to
  slv_seq_state_e seq_step;
  logic seq_chol_step;

  assign seq_step = (seq_state inside {SEQ_WAIT_PASS, SEQ_WAIT_SCALAR}) ? seq_return : seq_state;
  assign seq_chol_step = seq_step inside {SEQ_CHOL_DIAG, SEQ_CHOL_D, SEQ_CHOL_P, SEQ_CHOL_TEST,
                                          SEQ_CHOL_DECIDE, SEQ_CHOL_RCP, SEQ_CHOL_WRITE,
                                          SEQ_CHOL_OFF, SEQ_CHOL_NEXT};

  // The running job as the queue handed it over
  gmb_slv_job_t taken_job_q;
  logic abort_seen_q;
  logic [TapCountWidth-1:0] taps_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_job_q    <= '0;
      abort_seen_q   <= 1'b0;
      taps_written_q <= '0;
    end else begin
      if (pop) begin
        taken_job_q    <= queue_engine_job;
        abort_seen_q   <= 1'b0;
        taps_written_q <= '0;
      end else begin
        if (queue_engine_abort && !slv_ctl_done) begin
          abort_seen_q <= 1'b1;
        end
        if (slv_teq_tap_valid) begin
          taps_written_q <= taps_written_q + 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Queue
  a_count_range :
  assert property (count_q <= CountWidth'(Depth));

  a_ready_when_room :
  assert property (slv_ctl_job_ready |-> count_q != CountWidth'(Depth));

  // At most one job per line, waiting or running
  a_one_job_per_line :
  assert property (lines_distinct());

  a_refused_only_when_offered :
  assert property (slv_ctl_job_refused |-> ctl_slv_job_valid && slv_ctl_job_ready);

  a_refused_not_queued :
  assert property (slv_ctl_job_refused |-> !push);

  a_out_of_range_refused :
  assert property (ctl_slv_job_valid && slv_ctl_job_ready
      && (32'(ctl_slv_job_line) >= NUM_LINES) |-> slv_ctl_job_refused);

  // One job in the engine at a time, and a done only for it
  a_pop_only_when_idle :
  assert property (pop |-> !running_q);

  a_done_only_when_running :
  assert property (engine_queue_done |-> running_q);

  a_head_valid :
  assert property (queue_engine_valid |-> count_q != '0);

  // The entry count follows pushes and pops
  a_count_step :
  assert property (rst_n |=> count_q == $past(count_q + CountWidth'(push) - CountWidth'(pop)));

  // Arrival order, so the job behind the head moves up on a pop
  a_order_on_pop :
  assert property (pop && (count_q > CountWidth'(1)) |=> entry_jobs[0] == $past(entry_jobs[1]));

  // Jobs reach the engine in arrival order, and an idle engine takes the head
  a_order_on_take :
  assert property (pop |-> queue_engine_job == order_q[0]);

  a_idle_engine_takes :
  assert property (queue_engine_valid && (seq_state == SEQ_IDLE) |-> pop);

  a_engine_busy :
  assert property (running_q == (seq_state != SEQ_IDLE));

  // Sequencer encodings
  a_state_kind :
  assert property (seq_state <= SEQ_WAIT_SCALAR);

  a_return_kind :
  assert property (seq_return < SEQ_DONE
      && (!(seq_state inside {SEQ_WAIT_PASS, SEQ_WAIT_SCALAR}) || (seq_return != SEQ_IDLE)));

  a_chol_kind :
  assert property (seq_chol inside {CHOL_RYY_PLAIN, CHOL_RYY_LOADED, CHOL_RDELTA});

  a_chol_size :
  assert property (seq_chol_step |-> seq_chol_size == ((seq_chol == CHOL_RDELTA)
      ? slv_index_t'(seq_job.window) : slv_index_t'(seq_job.taps)));

  // Progress: only the idle state, the abort drain and the waits hold, and
  // every loop edge moves its counter one step towards its end
  a_one_cycle_steps :
  assert property (seq_state == $past(
      seq_state
  ) |-> seq_state inside {SEQ_IDLE, SEQ_ABORT, SEQ_WAIT_PASS, SEQ_WAIT_SCALAR, SEQ_CONVERT,
                          SEQ_TAPS});

  a_chol_advance :
  assert property ($past(
      seq_state
  ) == SEQ_CHOL_NEXT && seq_state == SEQ_CHOL_DIAG |-> seq_loop == $past(
      seq_loop
  ) + 1'b1 || (seq_loop == '0 && seq_chol == CHOL_RYY_LOADED && $past(
      seq_chol
  ) == CHOL_RYY_PLAIN));

  a_z_advance :
  assert property ($past(
      seq_state
  ) == SEQ_Z_NEXT && seq_state == SEQ_Z_LOAD |-> seq_loop == $past(
      seq_loop
  ) + 1'b1);

  a_rdelta_advance :
  assert property ($past(
      seq_state
  ) == SEQ_RD_NEXT && seq_state == SEQ_RD_LOAD |-> seq_loop == $past(
      seq_loop
  ) + 1'b1);

  a_forward_advance :
  assert property ($past(
      seq_state
  ) == SEQ_FWD_NEXT && seq_state == SEQ_FWD |-> seq_loop == $past(
      seq_loop
  ) + 1'b1);

  a_back_advance :
  assert property ($past(
      seq_state
  ) == SEQ_BACK_NEXT && seq_state == SEQ_BACK_V |-> seq_loop == $past(
      seq_loop
  ) - 1'b1);

  a_iteration_advance :
  assert property ($past(
      seq_state
  ) == SEQ_ITER_NEXT && seq_state == SEQ_FWD |-> seq_iteration == $past(
      seq_iteration
  ) + 1'b1);

  a_delay_advance :
  assert property ($past(
      seq_state
  ) == SEQ_DELAY_NEXT && seq_state == SEQ_DELAY_START |-> seq_delay == $past(
      seq_delay
  ) + 1'b1);

  a_retry_advance :
  assert property ($past(
      seq_state
  ) == SEQ_CHOL_DECIDE && seq_state == SEQ_RD_LOAD |-> seq_attempt == $past(
      seq_attempt
  ) + 1'b1);

  // An abort ends the job within the drain, and a failed Ryy pivot ends it
  // on the next cycle with the flag
  a_abort_drain :
  assert property (seq_kill |-> ##[1:AbortCycles] slv_ctl_done);

  a_singular_flag :
  assert property (!seq_kill && seq_state == SEQ_CHOL_DECIDE && seq_chol != CHOL_RDELTA
      && !seq_pivot_ok |=> slv_ctl_done && slv_ctl_result.status == SLV_COND);

  // Loop counters stay inside the counts that the job sets
  a_chol_column_bound :
  assert property (seq_state inside {SEQ_CHOL_DIAG, SEQ_CHOL_D, SEQ_CHOL_P, SEQ_CHOL_TEST,
                                     SEQ_CHOL_DECIDE, SEQ_CHOL_RCP, SEQ_CHOL_WRITE, SEQ_CHOL_OFF}
      |-> seq_loop < seq_chol_size);

  a_z_row_bound :
  assert property (seq_state inside {SEQ_Z_LOAD, SEQ_Z_ROW}
      |-> seq_loop < slv_index_t'(seq_job.taps));

  a_rdelta_row_bound :
  assert property (seq_state inside {SEQ_RD_LOAD, SEQ_RD_ROW}
      |-> seq_loop < slv_index_t'(seq_job.window));

  a_forward_row_bound :
  assert property (seq_state == SEQ_FWD |-> seq_loop < slv_index_t'(seq_job.window));

  a_back_row_bound :
  assert property (seq_state == SEQ_BACK_V
      |-> seq_loop < (seq_final ? slv_index_t'(seq_job.taps) : slv_index_t'(seq_job.window)));

  a_delay_bound :
  assert property (seq_state inside {SEQ_DELAY_START, SEQ_RD_LOAD, SEQ_MD_SUM, SEQ_SHIFT,
                                     SEQ_FWD, SEQ_NORM, SEQ_AUTO, SEQ_BEST, SEQ_DELAY_FAIL}
      |-> SlvDelaysWidth'(seq_delay) < seq_job.delays);

  a_iteration_bound :
  assert property (seq_state inside {SEQ_FWD, SEQ_BACK_V, SEQ_NORM, SEQ_SCALE_B} && !seq_final
      |-> seq_iteration < seq_job.iterations);

  a_final_skips_norm :
  assert property (seq_state == SEQ_NORM |-> !seq_final);

  a_issue_word_bound :
  assert property (issue_active |-> {1'b0, issue_word} < issue_words);

  a_issue_group_bound :
  assert property (issue_active && issue_ring |-> {1'b0, issue_group} < issue_dot_end);

  // Taps go out in index order for the running job's line, and one commit
  // follows with the generation that the queue accepted
  a_tap_order :
  assert property (slv_teq_tap_valid |-> 32'(slv_teq_tap_index) == 32'(taps_written_q)
      && slv_teq_tap_line == taken_job_q.line);

  a_commit_after_all_taps :
  assert property (slv_teq_commit |-> 32'(taps_written_q) == SlvTapsMax);

  a_commit_generation :
  assert property (slv_teq_commit |-> slv_teq_commit_gen == taken_job_q.gen
      && slv_teq_commit_line == taken_job_q.line);

  a_commit_with_ok :
  assert property (slv_teq_commit |-> slv_ctl_done && (slv_ctl_result.status == SLV_OK)
      && (slv_ctl_result.gen == taken_job_q.gen));

  a_no_tap_after_abort :
  assert property (abort_seen_q |-> !slv_teq_tap_valid && !slv_teq_commit);

  a_aborted_result :
  assert property (abort_seen_q && slv_ctl_done |-> slv_ctl_result.status == SLV_ABORTED);

endmodule

bind gmb_slv gmb_slv_chk #(
    .NUM_LINES(NUM_LINES)
) u_slv_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_slv_job_valid  (ctl_slv_job_valid),
    .slv_ctl_job_ready  (slv_ctl_job_ready),
    .ctl_slv_job_line   (ctl_slv_job.line),
    .ctl_slv_job        (ctl_slv_job),
    .slv_ctl_job_refused(slv_ctl_job_refused),
    .push               (u_queue.push),
    .pop                (u_queue.pop),
    .queue_engine_valid (queue_engine_valid),
    .queue_engine_job   (queue_engine_job),
    .queue_engine_abort (queue_engine_abort),
    .engine_queue_done  (engine_queue_done),
    .running_q          (u_queue.running_q),
    .running_line_q     (u_queue.running_line_q),
    .count_q            (u_queue.count_q),
    .entry_bits         (u_queue.entry_q),
    .seq_state          (u_seq.state_q),
    .seq_return         (u_seq.return_q),
    .seq_chol           (u_seq.chol_q),
    .seq_attempt        (u_seq.attempt_q),
    .seq_kill           (seq_kill),
    .seq_pivot_ok       (scalar_seq_pivot_ok),
    .seq_job            (seq_job),
    .seq_loop           (u_seq.loop_q),
    .seq_chol_size      (u_seq.chol_size_q),
    .seq_delay          (u_seq.delay_q),
    .seq_iteration      (u_seq.iteration_q),
    .seq_final          (u_seq.final_q),
    .issue_active       (u_issue.active_q),
    .issue_ring         (u_issue.ring),
    .issue_word         (u_issue.word_q),
    .issue_words        (u_issue.words),
    .issue_group        (u_issue.group_q),
    .issue_dot_end      (u_issue.dot_end_q),
    .slv_teq_tap_valid  (slv_teq_tap_valid),
    .slv_teq_tap_line   (slv_teq_tap_line),
    .slv_teq_tap_index  (slv_teq_tap_index),
    .slv_teq_commit     (slv_teq_commit),
    .slv_teq_commit_line(slv_teq_commit_line),
    .slv_teq_commit_gen (slv_teq_commit_gen),
    .slv_ctl_done       (slv_ctl_done),
    .slv_ctl_result     (slv_ctl_result)
);
