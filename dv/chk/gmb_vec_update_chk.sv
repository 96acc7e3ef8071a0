// Checker for gmb_vec_update

module gmb_vec_update_chk
  import gmb_vec_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                         s_err_tvalid,
    input logic                         s_err_tready,
    input logic [2*VecErrPartWidth-1:0] s_err_tdata,
    input logic [     VecLineWidth-1:0] s_err_tid,
    input logic [  VecErrUserWidth-1:0] s_err_tuser,

    input logic [VecSeqWidth-1:0] upd_sync_rd_count,

    input logic                    upd_us_pat_rd_valid,
    input logic                    us_upd_pat_rd_ready,
    input logic [VecToneWidth-1:0] upd_us_pat_rd_tone,
    input logic                    us_upd_pat_rsp_valid,
    input logic                    upd_ds_pat_rd_valid,
    input logic                    ds_upd_pat_rd_ready,
    input logic [VecToneWidth-1:0] upd_ds_pat_rd_tone,
    input logic                    ds_upd_pat_rsp_valid,

    input logic mat_upd_err_valid,
    input logic mat_upd_done_valid,
    input logic upd_mat_busy,

    input logic              upd_us_coef_req_valid,
    input logic              us_upd_coef_req_ready,
    input gmb_vec_coef_req_t upd_us_coef_req,
    input logic              upd_ds_coef_req_valid,
    input logic              ds_upd_coef_req_ready,
    input gmb_vec_coef_req_t upd_ds_coef_req,
    input logic              upd_diag_req_valid,
    input logic              diag_upd_req_ready,
    input gmb_vec_diag_req_t upd_diag_req,
    input logic              diag_upd_rsp_valid,

    input gmb_vec_upd_events_t upd_ctl_events,
    input logic                upd_ctl_busy,

    input logic ds_job_push,
    input logic ds_job_ready,
    input logic ds_pattern_rsp_ready,
    input logic us_err_push,
    input logic us_err_ready,
    input logic us_recip_push,
    input logic us_recip_ready,
    input logic us_tag_push,
    input logic us_tag_ready,
    input logic us_tag_valid,
    input logic us_pattern_rsp_ready,
    input logic us_row_push,
    input logic us_cancel_ready,
    input logic us_add_ready
);

  localparam int unsigned PendingMax = QUEUE_DEPTH + 2;
  localparam int unsigned CountWidth = 16;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  // These run without the disable, because they judge the cycles in reset.
  // A reset that is still unknown, before the first one, is not judged.
  a_reset_refuses_reports :
  assert property (disable iff (1'b0) rst_n === 1'b0 |-> !s_err_tready);

  // Flops that start in a random state leave reset only at the first clock
  // edge when the reset has no falling edge, so quiet outputs are asked for
  // from the second edge of a reset on.
  logic reset_held_q;

  initial reset_held_q = 1'b0;

  always @(posedge clk) begin
    reset_held_q <= (rst_n === 1'b0);
  end

  a_reset_quiet :
  assert property (disable iff (1'b0) rst_n === 1'b0 && reset_held_q |->
      !upd_us_coef_req_valid && !upd_ds_coef_req_valid && !upd_diag_req_valid &&
      !upd_us_pat_rd_valid && !upd_ds_pat_rd_valid && !upd_mat_busy && upd_ctl_events == '0);

  a_outputs_known :
  assert property (!$isunknown(
      {
        s_err_tready,
        upd_us_coef_req_valid,
        upd_ds_coef_req_valid,
        upd_diag_req_valid,
        upd_us_pat_rd_valid,
        upd_ds_pat_rd_valid,
        upd_mat_busy,
        upd_ctl_busy,
        upd_ctl_events,
        upd_sync_rd_count
      }
  ));

  // Requests held while refused
  a_ds_coef_held :
  assert property (rst_n && upd_ds_coef_req_valid && !ds_upd_coef_req_ready |=>
      upd_ds_coef_req_valid && $stable(
      upd_ds_coef_req
  ));

  a_us_coef_held :
  assert property (rst_n && upd_us_coef_req_valid && !us_upd_coef_req_ready |=>
      upd_us_coef_req_valid && $stable(
      upd_us_coef_req
  ));

  a_diag_held :
  assert property (rst_n && upd_diag_req_valid && !diag_upd_req_ready |=>
      upd_diag_req_valid && $stable(
      upd_diag_req
  ));

  a_ds_pattern_held :
  assert property (rst_n && upd_ds_pat_rd_valid && !ds_upd_pat_rd_ready |=>
      upd_ds_pat_rd_valid && $stable(
      upd_ds_pat_rd_tone
  ));

  a_us_pattern_held :
  assert property (rst_n && upd_us_pat_rd_valid && !us_upd_pat_rd_ready |=>
      upd_us_pat_rd_valid && $stable(
      upd_us_pat_rd_tone
  ));

  a_requests_known :
  assert property (upd_ds_coef_req_valid |-> !$isunknown(upd_ds_coef_req));

  a_us_requests_known :
  assert property (upd_us_coef_req_valid |-> !$isunknown(upd_us_coef_req));

  a_diag_requests_known :
  assert property (upd_diag_req_valid |-> !$isunknown(upd_diag_req));

  // Request kinds of each port
  a_ds_coef_sub :
  assert property (upd_ds_coef_req_valid |-> upd_ds_coef_req.op == COEF_OP_SUB &&
      upd_ds_coef_req.term_en != '0);

  a_us_coef_sub :
  assert property (upd_us_coef_req_valid |-> upd_us_coef_req.op == COEF_OP_SUB &&
      upd_us_coef_req.term_en != '0);

  a_diag_read_or_add :
  assert property (upd_diag_req_valid |->
      upd_diag_req.op == DIAG_OP_READ || upd_diag_req.op == DIAG_OP_ADD);

  // Busy covers the upstream walk
  a_busy_covers_coef :
  assert property (upd_us_coef_req_valid |-> upd_mat_busy);

  a_busy_covers_diag :
  assert property (upd_diag_req_valid |-> upd_mat_busy);

  a_busy_covers_pattern :
  assert property (upd_us_pat_rd_valid |-> upd_mat_busy);

  a_busy_same :
  assert property (upd_ctl_busy == upd_mat_busy);

  a_busy_starts_on_errors_or_done :
  assert property (rst_n && !upd_mat_busy ##1 upd_mat_busy |-> $past(
      mat_upd_done_valid || mat_upd_err_valid
  ));

  a_done_ends_busy :
  assert property (upd_ctl_events.sync_done |-> !upd_mat_busy && $past(upd_mat_busy));

  a_busy_ends_with_done :
  assert property (rst_n && upd_mat_busy ##1 !upd_mat_busy |-> upd_ctl_events.sync_done || $past(
      mat_upd_done_valid
  ));

  // Matrix writes come at most every other cycle
  a_err_write_spacing :
  assert property (mat_upd_err_valid |=> !mat_upd_err_valid);

  // One outcome per taken sample
  // The count covers the queue, the judge stage and the outcome register.
  gmb_vec_mask_t                  outcome_lines;
  logic          [CountWidth-1:0] pending_q;
  logic                           report_taken;
  logic                           outcome_pulse;

  assign outcome_lines = upd_ctl_events.applied | upd_ctl_events.drop_age |
      upd_ctl_events.drop_adapt | upd_ctl_events.drop_incomplete | upd_ctl_events.drop_band;
  assign report_taken = s_err_tvalid && s_err_tready;
  assign outcome_pulse = outcome_lines != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + CountWidth'(report_taken) - CountWidth'(outcome_pulse);
    end
  end

  a_one_outcome :
  assert property ($countones(
      {
    upd_ctl_events.applied,
    upd_ctl_events.drop_age,
    upd_ctl_events.drop_adapt,
    upd_ctl_events.drop_incomplete,
    upd_ctl_events.drop_band
  }
  ) <= 1);

  a_outcome_has_sample :
  assert property (outcome_pulse |-> pending_q != '0);

  a_pending_bound :
  assert property (pending_q <= CountWidth'(PendingMax));

  a_queue_full_refuses :
  assert property (pending_q < CountWidth'(QUEUE_DEPTH) && $past(rst_n) |-> s_err_tready);

  a_report_known :
  assert property (report_taken |-> !$isunknown({s_err_tdata, s_err_tid, s_err_tuser}));

  // Responses only for requests taken
  logic [CountWidth-1:0] ds_pattern_wait_q;
  logic [CountWidth-1:0] us_pattern_wait_q;
  logic [CountWidth-1:0] diag_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_pattern_wait_q <= '0;
      us_pattern_wait_q <= '0;
      diag_wait_q       <= '0;
    end else begin
      ds_pattern_wait_q <= ds_pattern_wait_q +
          CountWidth'(upd_ds_pat_rd_valid && ds_upd_pat_rd_ready) -
          CountWidth'(ds_upd_pat_rsp_valid);
      us_pattern_wait_q <= us_pattern_wait_q +
          CountWidth'(upd_us_pat_rd_valid && us_upd_pat_rd_ready) -
          CountWidth'(us_upd_pat_rsp_valid);
      diag_wait_q <= diag_wait_q + CountWidth'(upd_diag_req_valid && diag_upd_req_ready) -
          CountWidth'(diag_upd_rsp_valid);
    end
  end

  a_ds_pattern_rsp_expected :
  assert property (ds_upd_pat_rsp_valid |-> ds_pattern_wait_q != '0);

  a_us_pattern_rsp_expected :
  assert property (us_upd_pat_rsp_valid |-> us_pattern_wait_q != '0);

  a_diag_rsp_expected :
  assert property (diag_upd_rsp_valid |-> diag_wait_q != '0 && us_tag_valid);

  // Internal queues sized by credit never refuse a push
  a_ds_job_room :
  assert property (ds_job_push |-> ds_job_ready);

  a_ds_pattern_room :
  assert property (ds_upd_pat_rsp_valid |-> ds_pattern_rsp_ready);

  a_us_err_room :
  assert property (us_err_push |-> us_err_ready);

  a_us_recip_room :
  assert property (us_recip_push |-> us_recip_ready);

  a_us_tag_room :
  assert property (us_tag_push |-> us_tag_ready);

  a_us_pattern_room :
  assert property (us_upd_pat_rsp_valid |-> us_pattern_rsp_ready);

  a_us_rows_room :
  assert property (us_row_push |-> us_cancel_ready && us_add_ready);

  // Cases worth seeing
  c_queue_full :
  cover property (rst_n && !s_err_tready);

  c_walk_done :
  cover property (upd_ctl_events.sync_done);

  c_sync_skip :
  cover property (upd_ctl_events.sync_skip);

  c_reports_during_walk :
  cover property (upd_mat_busy && upd_ds_coef_req_valid && upd_us_coef_req_valid);

  c_each_drop :
  cover property (upd_ctl_events.drop_incomplete != '0 ##[1:$] upd_ctl_events.drop_band != '0);

endmodule

bind gmb_vec_update gmb_vec_update_chk #(
    .QUEUE_DEPTH(ReportQueueDepth)
) u_gmb_vec_update_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_err_tvalid         (s_err_tvalid),
    .s_err_tready         (s_err_tready),
    .s_err_tdata          (s_err_tdata),
    .s_err_tid            (s_err_tid),
    .s_err_tuser          (s_err_tuser),
    .upd_sync_rd_count    (upd_sync_rd_count),
    .upd_us_pat_rd_valid  (upd_us_pat_rd_valid),
    .us_upd_pat_rd_ready  (us_upd_pat_rd_ready),
    .upd_us_pat_rd_tone   (upd_us_pat_rd_tone),
    .us_upd_pat_rsp_valid (us_upd_pat_rsp_valid),
    .upd_ds_pat_rd_valid  (upd_ds_pat_rd_valid),
    .ds_upd_pat_rd_ready  (ds_upd_pat_rd_ready),
    .upd_ds_pat_rd_tone   (upd_ds_pat_rd_tone),
    .ds_upd_pat_rsp_valid (ds_upd_pat_rsp_valid),
    .mat_upd_err_valid    (mat_upd_err_valid),
    .mat_upd_done_valid   (mat_upd_done_valid),
    .upd_mat_busy         (upd_mat_busy),
    .upd_us_coef_req_valid(upd_us_coef_req_valid),
    .us_upd_coef_req_ready(us_upd_coef_req_ready),
    .upd_us_coef_req      (upd_us_coef_req),
    .upd_ds_coef_req_valid(upd_ds_coef_req_valid),
    .ds_upd_coef_req_ready(ds_upd_coef_req_ready),
    .upd_ds_coef_req      (upd_ds_coef_req),
    .upd_diag_req_valid   (upd_diag_req_valid),
    .diag_upd_req_ready   (diag_upd_req_ready),
    .upd_diag_req         (upd_diag_req),
    .diag_upd_rsp_valid   (diag_upd_rsp_valid),
    .upd_ctl_events       (upd_ctl_events),
    .upd_ctl_busy         (upd_ctl_busy),
    .ds_job_push          (u_ds.job_push),
    .ds_job_ready         (u_ds.job_in_ready),
    .ds_pattern_rsp_ready (u_ds.pattern_in_ready),
    .us_err_push          (u_us.err_read_q),
    .us_err_ready         (u_us.err_in_ready),
    .us_recip_push        (u_us.diag_upd_rsp_valid && u_us.tag_head_read),
    .us_recip_ready       (u_us.recip_in_ready),
    .us_tag_push          (u_us.diag_take),
    .us_tag_ready         (u_us.tag_in_ready),
    .us_tag_valid         (u_us.tag_head_valid),
    .us_pattern_rsp_ready (u_us.pattern_in_ready),
    .us_row_push          (u_us.row_push),
    .us_cancel_ready      (u_us.cancel_in_ready),
    .us_add_ready         (u_us.add_in_ready)
);
