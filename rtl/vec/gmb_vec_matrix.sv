module gmb_vec_matrix
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PART_WIDTH = VecUsPartWidth,
    parameter int unsigned USER_WIDTH = VecUsUserWidth,
    parameter bit          UPSTREAM   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Head symbol from the buffer
    input  logic         buf_mat_sym_valid,
    output logic         mat_buf_sym_ready,
    input  gmb_vec_sym_t buf_mat_sym,

    output logic                                      mat_buf_rd_valid,
    output logic [VecToneWidth-1:0]                   mat_buf_rd_tone,
    output logic                                      mat_buf_rd_last,
    input  logic [    VecLines-1:0][2*PART_WIDTH-1:0] buf_mat_rd_data,

    // Output stream
    output logic                    m_tvalid,
    input  logic                    m_tready,
    output logic [2*PART_WIDTH-1:0] m_tdata,
    output logic [VecLineWidth-1:0] m_tid,
    output logic [  USER_WIDTH-1:0] m_tuser,
    output logic                    m_tlast,

    // Coefficient rows, data VecCoefReadLatency cycles later
    output logic                       mat_coef_rd_valid,
    output logic [VecRowAddrWidth-1:0] mat_coef_rd_row,
    input  logic [    VecRowWidth-1:0] coef_mat_rd_data,

    // Direct-path estimates, upstream, data VecDiagReadLatency cycles later
    output logic                                    mat_diag_rd_valid,
    output logic              [VecRowAddrWidth-1:0] mat_diag_rd_row,
    input  gmb_vec_diag_row_t                       diag_mat_rd_data,

    // Sync errors and finished sync sets to the update unit, upstream
    output logic                                     mat_upd_err_valid,
    output logic               [VecRowAddrWidth-1:0] mat_upd_err_row,
    output logic               [VecSyncErrWidth-1:0] mat_upd_err_data,
    output logic                                     mat_upd_done_valid,
    output gmb_vec_sync_done_t                       mat_upd_done,
    input  logic                                     upd_mat_busy,

    // Downstream sync table and count for the update unit
    input  logic                [VecSeqWidth-1:0] upd_sync_rd_count,
    output gmb_vec_sync_entry_t                   sync_upd_entry,

    // Sync pattern reads by the update unit
    input  logic                       upd_pat_rd_valid,
    output logic                       pat_upd_rd_ready,
    input  logic [   VecToneWidth-1:0] upd_pat_rd_tone,
    output logic                       pat_upd_rsp_valid,
    output logic [VecPatternWidth-1:0] pat_upd_rsp_data,

    // Configuration, sync reference, pilots and the pattern window
    input  gmb_vec_live_t     ctl_mat_live,
    input  gmb_vec_pilot_t    ctl_mat_pilot,
    input  logic              ctl_mat_sync_commit,
    input  gmb_vec_sync_ref_t ctl_mat_sync_ref,
    output gmb_vec_sync_ref_t mat_ctl_sync_ref,

    input  logic                                   ctl_pat_req_valid,
    output logic                                   pat_ctl_req_ready,
    input  gmb_vec_pat_req_t                       ctl_pat_req,
    output logic                                   pat_ctl_rsp_valid,
    output logic             [VecPatternWidth-1:0] pat_ctl_rsp_data,

    output gmb_vec_mask_t mat_ctl_sat
);

endmodule
