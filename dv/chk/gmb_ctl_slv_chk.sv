// Checker for the solver job port and the interlocks of solver jobs

module gmb_ctl_slv_chk
  import gmb_pkg::*;
  import gmb_slv_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input logic            ctl_slv_job_valid,
    input logic            slv_ctl_job_ready,
    input gmb_slv_job_t    ctl_slv_job,
    input logic            slv_ctl_job_refused,
    input logic            slv_ctl_done,
    input gmb_slv_result_t slv_ctl_result,

    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status
);

  logic [NUM_LINES-1:0] in_flight_q;
  logic                 job_taken;

  assign job_taken = ctl_slv_job_valid && slv_ctl_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (job_taken && !slv_ctl_job_refused && (32'(ctl_slv_job.line) == line)) begin
          in_flight_q[line] <= 1'b1;
        end else if (slv_ctl_done && (32'(slv_ctl_result.line) == line)) begin
          in_flight_q[line] <= 1'b0;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Offers
  a_job_known :
  assert property (ctl_slv_job_valid |-> !$isunknown(ctl_slv_job));

  a_job_line_exists :
  assert property (ctl_slv_job_valid |-> 32'(ctl_slv_job.line) < NUM_LINES);

  a_never_refused :
  assert property (!slv_ctl_job_refused);

  a_one_job_per_line :
  assert property (job_taken |-> !in_flight_q[ctl_slv_job.line]);

  a_job_generation :
  assert property (job_taken |-> ctl_slv_job.gen == tim_ctl_status[ctl_slv_job.line].gen);

  a_no_job_while_switching :
  assert property (job_taken |-> !tim_ctl_status[ctl_slv_job.line].bank_pending);

  // Results
  a_done_for_job :
  assert property (slv_ctl_done |-> in_flight_q[slv_ctl_result.line]);

  // Interlocks
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    a_no_switch_in_flight :
    assert property (ctl_line_cmd[line].bank_switch |-> !in_flight_q[line]);

    a_bank_still_during_job :
    assert property (in_flight_q[line] && !ctl_line_cmd[line].soft_reset |=> $stable(
        tim_ctl_status[line].active_bank
    ));
  end

  c_job_taken :
  cover property (job_taken);

  c_job_ok :
  cover property (slv_ctl_done && (slv_ctl_result.status == SLV_OK));

  c_job_aborted :
  cover property (slv_ctl_done && (slv_ctl_result.status == SLV_ABORTED));

endmodule

bind gmb_ctl gmb_ctl_slv_chk #(
    .NUM_LINES(NUM_LINES)
) u_gmb_ctl_slv_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_slv_job_valid  (ctl_slv_job_valid),
    .slv_ctl_job_ready  (slv_ctl_job_ready),
    .ctl_slv_job        (ctl_slv_job),
    .slv_ctl_job_refused(slv_ctl_job_refused),
    .slv_ctl_done       (slv_ctl_done),
    .slv_ctl_result     (slv_ctl_result),
    .ctl_line_cmd       (ctl_line_cmd),
    .tim_ctl_status     (tim_ctl_status)
);
