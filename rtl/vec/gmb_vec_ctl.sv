module gmb_vec_ctl
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [VecApbAddrWidth-1:0] paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [VecApbDataWidth-1:0] pwdata,
    input  logic [                3:0] pstrb,
    input  logic [                2:0] pprot,
    output logic [VecApbDataWidth-1:0] prdata,
    output logic                       pready,
    output logic                       pslverr,

    output logic irq,

    // Configuration of both directions
    output gmb_vec_cfg_t   ctl_us_cfg,
    output gmb_vec_cfg_t   ctl_ds_cfg,
    output gmb_vec_live_t  ctl_us_live,
    output gmb_vec_live_t  ctl_ds_live,
    output gmb_vec_pilot_t ctl_us_pilot,
    output gmb_vec_pilot_t ctl_ds_pilot,

    // Buffers
    output logic                ctl_us_flush,
    input  logic                us_ctl_flush_busy,
    input  logic                us_ctl_flush_done,
    input  gmb_vec_buf_events_t us_ctl_buf_events,
    output logic                ctl_ds_flush,
    input  logic                ds_ctl_flush_busy,
    input  logic                ds_ctl_flush_done,
    input  gmb_vec_buf_events_t ds_ctl_buf_events,

    // Matrices: saturation, sync references and pattern windows
    input  gmb_vec_mask_t     us_ctl_sat,
    input  gmb_vec_mask_t     ds_ctl_sat,
    output logic              ctl_us_sync_commit,
    output gmb_vec_sync_ref_t ctl_us_sync_ref,
    input  gmb_vec_sync_ref_t us_ctl_sync_ref,
    output logic              ctl_ds_sync_commit,
    output gmb_vec_sync_ref_t ctl_ds_sync_ref,
    input  gmb_vec_sync_ref_t ds_ctl_sync_ref,

    output logic                                   ctl_us_pat_req_valid,
    input  logic                                   us_ctl_pat_req_ready,
    output gmb_vec_pat_req_t                       ctl_us_pat_req,
    input  logic                                   us_ctl_pat_rsp_valid,
    input  logic             [VecPatternWidth-1:0] us_ctl_pat_rsp_data,
    output logic                                   ctl_ds_pat_req_valid,
    input  logic                                   ds_ctl_pat_req_ready,
    output gmb_vec_pat_req_t                       ctl_ds_pat_req,
    input  logic                                   ds_ctl_pat_rsp_valid,
    input  logic             [VecPatternWidth-1:0] ds_ctl_pat_rsp_data,

    // Coefficient store windows and clears
    output logic                                ctl_us_coef_req_valid,
    input  logic                                us_ctl_coef_req_ready,
    output gmb_vec_coef_req_t                   ctl_us_coef_req,
    input  logic                                us_ctl_coef_rsp_valid,
    input  logic              [VecRowWidth-1:0] us_ctl_coef_rsp_row,
    output logic                                ctl_us_clear_valid,
    output gmb_vec_clear_t                      ctl_us_clear,
    input  gmb_vec_mask_t                       us_ctl_clear_busy,
    input  logic                                us_ctl_clear_done,

    output logic                                ctl_ds_coef_req_valid,
    input  logic                                ds_ctl_coef_req_ready,
    output gmb_vec_coef_req_t                   ctl_ds_coef_req,
    input  logic                                ds_ctl_coef_rsp_valid,
    input  logic              [VecRowWidth-1:0] ds_ctl_coef_rsp_row,
    output logic                                ctl_ds_clear_valid,
    output gmb_vec_clear_t                      ctl_ds_clear,
    input  gmb_vec_mask_t                       ds_ctl_clear_busy,
    input  logic                                ds_ctl_clear_done,

    // Direct-path window
    output logic              ctl_diag_req_valid,
    input  logic              diag_ctl_req_ready,
    output gmb_vec_diag_req_t ctl_diag_req,
    input  logic              diag_ctl_rsp_valid,
    input  gmb_vec_diag_row_t diag_ctl_rsp_row,

    // Update unit
    input gmb_vec_upd_events_t upd_ctl_events,
    input logic                upd_ctl_busy
);

endmodule
