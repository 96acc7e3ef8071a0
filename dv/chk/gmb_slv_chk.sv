// Checker for the solver job queue

module gmb_slv_chk
  import gmb_slv_pkg::*;
#(
    parameter  int unsigned NUM_LINES  = 4,
    localparam int unsigned Depth      = SlvQueueDepth,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned JobWidth   = $bits(gmb_slv_job_t),
    localparam int unsigned EntryWidth = JobWidth + 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ctl_slv_job_valid,
    input logic                        slv_ctl_job_ready,
    input logic [    SlvLineWidth-1:0] ctl_slv_job_line,
    input logic                        slv_ctl_job_refused,
    input logic                        push,
    input logic                        pop,
    input logic                        queue_engine_valid,
    input logic                        engine_queue_done,
    input logic                        running_q,
    input logic [    SlvLineWidth-1:0] running_line_q,
    input logic [      CountWidth-1:0] count_q,
    input logic [Depth*EntryWidth-1:0] entry_bits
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

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_count_range :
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

  // Arrival order: the job behind the head moves up on a pop
  a_order_on_pop :
  assert property (pop && (count_q > CountWidth'(1)) |=> entry_jobs[0] == $past(entry_jobs[1]));

endmodule

bind gmb_slv_queue gmb_slv_chk #(
    .NUM_LINES(NUM_LINES)
) u_slv_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_slv_job_valid  (ctl_slv_job_valid),
    .slv_ctl_job_ready  (slv_ctl_job_ready),
    .ctl_slv_job_line   (ctl_slv_job.line),
    .slv_ctl_job_refused(slv_ctl_job_refused),
    .push               (push),
    .pop                (pop),
    .queue_engine_valid (queue_engine_valid),
    .engine_queue_done  (engine_queue_done),
    .running_q          (running_q),
    .running_line_q     (running_line_q),
    .count_q            (count_q),
    .entry_bits         (entry_q)
);
