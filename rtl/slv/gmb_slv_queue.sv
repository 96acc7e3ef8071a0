// Solver job queue
//
// Up to four jobs wait in arrival order, at most one per line counting the job
// that runs. Entry 0 is the head, and a pop shifts the others down. An abort
// marks the line's waiting job, which still leaves through the head so that
// every accepted job ends with exactly one result, and it is passed on to the
// engine when the line's job is the one running.

module gmb_slv_queue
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

    output logic         queue_engine_valid,
    output gmb_slv_job_t queue_engine_job,
    output logic         queue_engine_aborted,
    input  logic         engine_queue_take,
    input  logic         engine_queue_done,
    output logic         queue_engine_abort
);

  localparam int unsigned Depth = SlvQueueDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned LinesMax = 1 << SlvLineWidth;

  typedef struct packed {
    logic         aborted;
    gmb_slv_job_t job;
  } entry_t;

  entry_t [       Depth-1:0] entry_q;
  logic   [  CountWidth-1:0] count_q;
  logic                      running_q;
  logic   [SlvLineWidth-1:0] running_line_q;

  logic                      offer_taken;
  logic                      line_busy;
  logic                      job_in_range;
  logic                      push;
  logic                      pop;
  logic   [  CountWidth-1:0] count_after_pop;
  logic   [    LinesMax-1:0] line_queued;
  logic   [    LinesMax-1:0] abort_lines;
  entry_t [       Depth-1:0] entry_next;

  // Lines with a waiting job
  always_comb begin
    line_queued = '0;
    for (int index = 0; index < Depth; index++) begin
      if (CountWidth'(index) < count_q) begin
        line_queued[entry_q[index].job.line] = 1'b1;
      end
    end
  end

  assign abort_lines = LinesMax'(ctl_slv_abort);


  // Admission
  assign job_in_range = (32'(ctl_slv_job.line) < NUM_LINES)
      && (ctl_slv_job.taps >= SlvTapsWidth'(SlvTapsMin))
      && (ctl_slv_job.taps <= SlvTapsWidth'(SlvTapsMax))
      && (ctl_slv_job.window != '0)
      && (ctl_slv_job.window <= SlvWindowWidth'(SlvWindowMax))
      && (ctl_slv_job.delays != '0)
      && (ctl_slv_job.delays <= SlvDelaysWidth'(SlvDelaysMax))
      && (ctl_slv_job.iterations != '0);
  assign line_busy = line_queued[ctl_slv_job.line]
      || (running_q && (running_line_q == ctl_slv_job.line));
  // Ready is gated by the reset itself, so that it is low in reset and high
  // from the first cycle after
  assign slv_ctl_job_ready = rst_n && (count_q != CountWidth'(Depth));
  assign offer_taken = ctl_slv_job_valid && slv_ctl_job_ready;
  assign push = offer_taken && job_in_range && !line_busy;
  assign slv_ctl_job_refused = offer_taken && !push;

  // Head
  assign queue_engine_valid = (count_q != '0) && !running_q;
  assign queue_engine_job = entry_q[0].job;
  assign queue_engine_aborted = entry_q[0].aborted || abort_lines[entry_q[0].job.line];
  assign pop = queue_engine_valid && engine_queue_take;
  assign count_after_pop = pop ? count_q - CountWidth'(1) : count_q;

  // Shift on pop, append on push, mark aborts in place
  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      if (pop && (index < Depth - 1)) begin
        entry_next[index] = entry_q[index+1];
      end else begin
        entry_next[index] = entry_q[index];
      end
      if (abort_lines[entry_next[index].job.line]) begin
        entry_next[index].aborted = 1'b1;
      end
      if (push && (CountWidth'(index) == count_after_pop)) begin
        entry_next[index] = '{aborted: 1'b0, job: ctl_slv_job};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (push || pop || (ctl_slv_abort != '0)) begin
      entry_q <= entry_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + CountWidth'(1);
    end else if (pop && !push) begin
      count_q <= count_q - CountWidth'(1);
    end
  end

  // The job in the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      running_line_q <= '0;
    end else if (pop) begin
      running_q      <= 1'b1;
      running_line_q <= entry_q[0].job.line;
    end else if (engine_queue_done) begin
      running_q <= 1'b0;
    end
  end

  assign queue_engine_abort = running_q && abort_lines[running_line_q];

endmodule
