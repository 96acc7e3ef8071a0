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

endmodule
