// Proof harness for the solver job queue with an abstract engine

module gmb_slv_queue_formal
  import gmb_slv_pkg::*;
#(
    parameter  int unsigned NUM_LINES  = 4,
    parameter  int unsigned ENGINE_MAX = 3,
    localparam int unsigned Depth      = SlvQueueDepth,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned AgeWidth   = 6,
    // Three waiting jobs and the running one may be ahead, each popped on the
    // cycle after the previous done. The bound is tight: one less fails.
    localparam int unsigned TokenBound = Depth * (ENGINE_MAX + 1) - 1
) (
    input logic clk,
    input logic rst_n,

    input logic               ctl_slv_job_valid,
    input gmb_slv_job_t       ctl_slv_job,
    input logic         [3:0] ctl_slv_abort,

    input logic engine_finish,
    input logic token_pick
);

  logic         slv_ctl_job_ready;
  logic         slv_ctl_job_refused;
  logic         queue_engine_valid;
  gmb_slv_job_t queue_engine_job;
  logic         queue_engine_aborted;
  logic         engine_queue_take;
  logic         engine_queue_done;
  logic         queue_engine_abort;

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

  // Abstract engine
  // It takes the head whenever it is idle, as the sequencer does, and ends a
  // job after 1 to ENGINE_MAX cycles, whatever the job holds.
  logic                busy_q;
  logic [AgeWidth-1:0] engine_age_q;

  assign engine_queue_take = !busy_q;
  assign engine_queue_done = busy_q
      && (engine_finish || (engine_age_q == AgeWidth'(ENGINE_MAX - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      engine_age_q <= '0;
    end else if (u_queue.pop) begin
      busy_q       <= 1'b1;
      engine_age_q <= '0;
    end else if (engine_queue_done) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      engine_age_q <= engine_age_q + 1'b1;
    end
  end

  // Tracked job
  // One accepted job, picked freely, is followed from its push to its done,
  // with the count of jobs ahead of it in the queue.
  logic                          token_waiting_q;
  logic                          token_running_q;
  gmb_slv_job_t                  token_job_q;
  logic         [CountWidth-1:0] token_ahead_q;
  logic         [  AgeWidth-1:0] token_age_q;
  logic                          token_push;
  logic                          token_pop;

  assign token_push = u_queue.push && token_pick && !token_waiting_q && !token_running_q;
  assign token_pop  = token_waiting_q && u_queue.pop && (token_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_waiting_q <= 1'b0;
      token_running_q <= 1'b0;
      token_job_q     <= '0;
      token_ahead_q   <= '0;
      token_age_q     <= '0;
    end else begin
      if (token_push) begin
        token_waiting_q <= 1'b1;
        token_job_q     <= ctl_slv_job;
        token_ahead_q   <= u_queue.count_q - CountWidth'(u_queue.pop);
        token_age_q     <= '0;
      end else if (token_pop) begin
        token_waiting_q <= 1'b0;
        token_running_q <= 1'b1;
      end else if (token_waiting_q && u_queue.pop) begin
        token_ahead_q <= token_ahead_q - 1'b1;
      end
      if (token_running_q && engine_queue_done) begin
        token_running_q <= 1'b0;
      end
      if ((token_waiting_q || token_running_q) && (token_age_q != '1)) begin
        token_age_q <= token_age_q + 1'b1;
      end
    end
  end

  // Line l has a job waiting or running
  function automatic logic line_held(input logic [SlvLineWidth-1:0] line);
    for (int index = 0; index < Depth; index++) begin
      if ((CountWidth'(index) < u_queue.count_q) && (u_queue.entry_q[index].job.line == line)) begin
        return 1'b1;
      end
    end
    return u_queue.running_q && (u_queue.running_line_q == line);
  endfunction

  always_comb begin
    if (rst_n && !first_cycle_q) begin
      // Order: the tracked job reaches the engine exactly when every job
      // ahead of it has, and unchanged
      if (token_pop) begin
        a_order : assert (queue_engine_job == token_job_q);
      end
      if (token_waiting_q) begin
        a_token_in_queue :
        assert (token_ahead_q < u_queue.count_q
                                   && u_queue.entry_q[token_ahead_q].job == token_job_q);
      end
      if (token_running_q) begin
        a_token_running :
        assert (u_queue.running_q && (u_queue.running_line_q == token_job_q.line));
      end

      // Every accepted job ends within the bound
      a_token_bound : assert (token_age_q <= AgeWidth'(TokenBound));

      // Bookkeeping
      a_count_range : assert (u_queue.count_q <= CountWidth'(Depth));
      a_ready : assert (slv_ctl_job_ready == (u_queue.count_q != CountWidth'(Depth)));
      a_engine_in_step : assert (busy_q == u_queue.running_q);
      if (u_queue.push) begin
        a_push_line_free : assert (!line_held(ctl_slv_job.line));
      end
      if (slv_ctl_job_refused) begin
        a_refused_not_queued : assert (!u_queue.push);
      end
    end
  end

endmodule
