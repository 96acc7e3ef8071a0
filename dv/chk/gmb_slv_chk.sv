// Checker for the solver's queue, loop bounds and tap commits

module gmb_slv_chk
  import gmb_slv_pkg::*;
#(
    parameter  int unsigned NUM_LINES     = 4,
    localparam int unsigned Depth         = SlvQueueDepth,
    localparam int unsigned CountWidth    = $clog2(Depth + 1),
    localparam int unsigned JobWidth      = $bits(gmb_slv_job_t),
    localparam int unsigned EntryWidth    = JobWidth + 1,
    localparam int unsigned TapCountWidth = $clog2(SlvTapsMax + 1)
) (
    input logic clk,
    input logic rst_n,

    // Queue
    input logic                                ctl_slv_job_valid,
    input logic                                slv_ctl_job_ready,
    input logic         [    SlvLineWidth-1:0] ctl_slv_job_line,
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
