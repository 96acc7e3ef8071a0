module gmb_vec_coef
  import gmb_vec_pkg::*;
#(
    parameter bit UPSTREAM = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Datapath reads, data VecCoefReadLatency cycles later
    input  logic                       mat_coef_rd_valid,
    input  logic [VecRowAddrWidth-1:0] mat_coef_rd_row,
    output logic [    VecRowWidth-1:0] coef_mat_rd_data,

    // Updates
    input  logic              upd_coef_req_valid,
    output logic              coef_upd_req_ready,
    input  gmb_vec_coef_req_t upd_coef_req,

    // APB window
    input  logic                                ctl_coef_req_valid,
    output logic                                coef_ctl_req_ready,
    input  gmb_vec_coef_req_t                   ctl_coef_req,
    output logic                                coef_ctl_rsp_valid,
    output logic              [VecRowWidth-1:0] coef_ctl_rsp_row,

    // Clears of the direction
    input  logic           ctl_coef_clear_valid,
    input  gmb_vec_clear_t ctl_coef_clear,
    output gmb_vec_mask_t  coef_ctl_clear_busy,
    output logic           coef_ctl_clear_done,

    // Direct-path store, upstream only
    input  logic                                    mat_diag_rd_valid,
    input  logic              [VecRowAddrWidth-1:0] mat_diag_rd_row,
    output gmb_vec_diag_row_t                       diag_mat_rd_data,

    input  logic              upd_diag_req_valid,
    output logic              diag_upd_req_ready,
    input  gmb_vec_diag_req_t upd_diag_req,
    output logic              diag_upd_rsp_valid,
    output gmb_vec_diag_row_t diag_upd_rsp_row,

    input  logic              ctl_diag_req_valid,
    output logic              diag_ctl_req_ready,
    input  gmb_vec_diag_req_t ctl_diag_req,
    output logic              diag_ctl_rsp_valid,
    output gmb_vec_diag_row_t diag_ctl_rsp_row
);

endmodule
