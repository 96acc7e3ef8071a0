// Solver job port shared by the lines
//
// Lines offer their jobs at once and the lowest line goes first. A line has at
// most one job in the solver, so the queue has room for every offer and a
// line waits at most a few cycles. Done pulses go back to the line of the
// result.

module gmb_ctl_slv_port
  import gmb_slv_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input  logic         [NUM_LINES-1:0] line_slv_job_valid,
    input  gmb_slv_job_t [NUM_LINES-1:0] line_slv_job,
    output logic         [NUM_LINES-1:0] slv_line_job_taken,
    output logic         [NUM_LINES-1:0] slv_line_job_refused,
    output logic         [NUM_LINES-1:0] slv_line_done,

    output logic                            ctl_slv_job_valid,
    input  logic                            slv_ctl_job_ready,
    output gmb_slv_job_t                    ctl_slv_job,
    input  logic                            slv_ctl_job_refused,
    input  logic                            slv_ctl_done,
    input  logic         [SlvLineWidth-1:0] slv_ctl_result_line
);

  logic [NUM_LINES-1:0] grant;

  // Lowest offering line
  always_comb begin
    grant       = '0;
    ctl_slv_job = '0;
    for (int line = NUM_LINES - 1; line >= 0; line--) begin
      if (line_slv_job_valid[line]) begin
        grant       = NUM_LINES'(1) << line;
        ctl_slv_job = line_slv_job[line];
      end
    end
  end

  assign ctl_slv_job_valid = |line_slv_job_valid;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    assign slv_line_job_taken[line] = grant[line] && slv_ctl_job_ready;
    assign slv_line_job_refused[line] = grant[line] && slv_ctl_job_refused;
    assign slv_line_done[line] = slv_ctl_done && (slv_ctl_result_line == SlvLineWidth'(line));
  end

endmodule
