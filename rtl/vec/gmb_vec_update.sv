// Update unit: adapts both directions' coefficients in the stores' free cycles
//
// Downstream, the CPEs' report samples are judged against the sync table and
// applied to the precoder rows of their decimated tones. Upstream, every
// complete sync set starts a walk over the sync errors that the matrix left,
// which updates the canceller rows and the direct-path estimates.

module gmb_vec_update
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CPE error reports
    input  logic                         s_err_tvalid,
    output logic                         s_err_tready,
    input  logic [2*VecErrPartWidth-1:0] s_err_tdata,
    input  logic [     VecLineWidth-1:0] s_err_tid,
    input  logic [  VecErrUserWidth-1:0] s_err_tuser,
    input  logic                         s_err_tlast,

    // Configuration and pilots of both directions
    input gmb_vec_live_t  ctl_upd_us_live,
    input gmb_vec_live_t  ctl_upd_ds_live,
    input gmb_vec_pilot_t ctl_upd_us_pilot,
    input gmb_vec_pilot_t ctl_upd_ds_pilot,

    // Downstream sync table and count
    output logic                [VecSeqWidth-1:0] upd_sync_rd_count,
    input  gmb_vec_sync_entry_t                   sync_upd_entry,
    input  gmb_vec_sync_ref_t                     ds_upd_sync_ref,

    // Sync pattern reads, both directions
    output logic                       upd_us_pat_rd_valid,
    input  logic                       us_upd_pat_rd_ready,
    output logic [   VecToneWidth-1:0] upd_us_pat_rd_tone,
    input  logic                       us_upd_pat_rsp_valid,
    input  logic [VecPatternWidth-1:0] us_upd_pat_rsp_data,

    output logic                       upd_ds_pat_rd_valid,
    input  logic                       ds_upd_pat_rd_ready,
    output logic [   VecToneWidth-1:0] upd_ds_pat_rd_tone,
    input  logic                       ds_upd_pat_rsp_valid,
    input  logic [VecPatternWidth-1:0] ds_upd_pat_rsp_data,

    // Upstream sync errors from the matrix
    input  logic                                     mat_upd_err_valid,
    input  logic               [VecRowAddrWidth-1:0] mat_upd_err_row,
    input  logic               [VecSyncErrWidth-1:0] mat_upd_err_data,
    input  logic                                     mat_upd_done_valid,
    input  gmb_vec_sync_done_t                       mat_upd_done,
    output logic                                     upd_mat_busy,

    // Coefficient changes, both directions
    output logic              upd_us_coef_req_valid,
    input  logic              us_upd_coef_req_ready,
    output gmb_vec_coef_req_t upd_us_coef_req,

    output logic              upd_ds_coef_req_valid,
    input  logic              ds_upd_coef_req_ready,
    output gmb_vec_coef_req_t upd_ds_coef_req,

    // Upstream direct-path store
    output logic              upd_diag_req_valid,
    input  logic              diag_upd_req_ready,
    output gmb_vec_diag_req_t upd_diag_req,
    input  logic              diag_upd_rsp_valid,
    input  gmb_vec_diag_row_t diag_upd_rsp_row,

    output gmb_vec_upd_events_t upd_ctl_events,
    output logic                upd_ctl_busy
);

  localparam int unsigned ReportQueueDepth = 64;

  gmb_vec_mask_t report_applied;
  gmb_vec_mask_t report_drop_age;
  gmb_vec_mask_t report_drop_adapt;
  gmb_vec_mask_t report_drop_incomplete;
  gmb_vec_mask_t report_drop_band;
  logic [$clog2(ReportQueueDepth+1)-1:0] report_queue_fill;
  logic report_busy;
  logic walk_sync_skip;
  logic walk_sync_done;

  // Downstream reports
  gmb_vec_update_ds #(
      .QUEUE_DEPTH(ReportQueueDepth)
  ) u_ds (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_err_tvalid          (s_err_tvalid),
      .s_err_tready          (s_err_tready),
      .s_err_tdata           (s_err_tdata),
      .s_err_tid             (s_err_tid),
      .s_err_tuser           (s_err_tuser),
      .ctl_upd_ds_live       (ctl_upd_ds_live),
      .ctl_upd_ds_pilot      (ctl_upd_ds_pilot),
      .upd_sync_rd_count     (upd_sync_rd_count),
      .sync_upd_entry        (sync_upd_entry),
      .ds_upd_sync_ref       (ds_upd_sync_ref),
      .upd_ds_pat_rd_valid   (upd_ds_pat_rd_valid),
      .ds_upd_pat_rd_ready   (ds_upd_pat_rd_ready),
      .upd_ds_pat_rd_tone    (upd_ds_pat_rd_tone),
      .ds_upd_pat_rsp_valid  (ds_upd_pat_rsp_valid),
      .ds_upd_pat_rsp_data   (ds_upd_pat_rsp_data),
      .upd_ds_coef_req_valid (upd_ds_coef_req_valid),
      .ds_upd_coef_req_ready (ds_upd_coef_req_ready),
      .upd_ds_coef_req       (upd_ds_coef_req),
      .report_applied        (report_applied),
      .report_drop_age       (report_drop_age),
      .report_drop_adapt     (report_drop_adapt),
      .report_drop_incomplete(report_drop_incomplete),
      .report_drop_band      (report_drop_band),
      .report_queue_fill     (report_queue_fill),
      .report_busy           (report_busy)
  );

  // Upstream walk
  gmb_vec_update_us u_us (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_upd_us_live      (ctl_upd_us_live),
      .ctl_upd_us_pilot     (ctl_upd_us_pilot),
      .upd_us_pat_rd_valid  (upd_us_pat_rd_valid),
      .us_upd_pat_rd_ready  (us_upd_pat_rd_ready),
      .upd_us_pat_rd_tone   (upd_us_pat_rd_tone),
      .us_upd_pat_rsp_valid (us_upd_pat_rsp_valid),
      .us_upd_pat_rsp_data  (us_upd_pat_rsp_data),
      .mat_upd_err_valid    (mat_upd_err_valid),
      .mat_upd_err_row      (mat_upd_err_row),
      .mat_upd_err_data     (mat_upd_err_data),
      .mat_upd_done_valid   (mat_upd_done_valid),
      .mat_upd_done         (mat_upd_done),
      .upd_mat_busy         (upd_mat_busy),
      .upd_us_coef_req_valid(upd_us_coef_req_valid),
      .us_upd_coef_req_ready(us_upd_coef_req_ready),
      .upd_us_coef_req      (upd_us_coef_req),
      .upd_diag_req_valid   (upd_diag_req_valid),
      .diag_upd_req_ready   (diag_upd_req_ready),
      .upd_diag_req         (upd_diag_req),
      .diag_upd_rsp_valid   (diag_upd_rsp_valid),
      .diag_upd_rsp_row     (diag_upd_rsp_row),
      .walk_sync_skip       (walk_sync_skip),
      .walk_sync_done       (walk_sync_done)
  );

  // Events and status
  assign upd_ctl_events.applied         = report_applied;
  assign upd_ctl_events.drop_age        = report_drop_age;
  assign upd_ctl_events.drop_adapt      = report_drop_adapt;
  assign upd_ctl_events.drop_incomplete = report_drop_incomplete;
  assign upd_ctl_events.drop_band       = report_drop_band;
  assign upd_ctl_events.sync_skip       = walk_sync_skip;
  assign upd_ctl_events.sync_done       = walk_sync_done;
  assign upd_ctl_busy                   = upd_mat_busy;

  logic unused_update_inputs;
  assign unused_update_inputs = ^{s_err_tlast, report_queue_fill, report_busy};

endmodule
