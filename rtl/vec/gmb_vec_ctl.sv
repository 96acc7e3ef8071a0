// Register control of the vectoring block
//
// An APB4 slave decodes the global block and the two direction blocks,
// whose register files hold the configuration, commands, counters and the
// windows onto the stores. Register accesses complete in their first access
// cycle and window accesses when the store answers. The interrupt is the OR
// of every enabled status bit.

module gmb_vec_ctl
  import gmb_vec_pkg::*;
  import gmb_vec_ctl_pkg::*;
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
  gmb_vec_ctl_access_t                            apb_access;
  logic                                           apb_global_valid;
  logic                                           apb_us_valid;
  logic                                           apb_ds_valid;
  logic                                           apb_diag_valid;
  gmb_vec_ctl_rsp_t                               global_apb_rsp;
  gmb_vec_ctl_rsp_t                               us_apb_rsp;
  gmb_vec_ctl_rsp_t                               ds_apb_rsp;
  gmb_vec_ctl_rsp_t                               diag_apb_rsp;
  gmb_vec_ctl_line_events_t                       us_irq_events;
  gmb_vec_ctl_line_events_t                       ds_irq_events;
  logic                                           us_irq_vec_refused;
  logic                                           ds_irq_vec_refused;
  gmb_vec_mask_t                                  ds_err_drop;
  logic                     [VecApbDataWidth-1:0] irq_event;
  logic                     [IrqStatus2Width-1:0] irq_event2;
  logic                                           pprot_unused;

  assign pprot_unused = ^pprot;

  // APB slave
  gmb_vec_ctl_apb u_apb (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .apb_access      (apb_access),
      .apb_global_valid(apb_global_valid),
      .apb_us_valid    (apb_us_valid),
      .apb_ds_valid    (apb_ds_valid),
      .apb_diag_valid  (apb_diag_valid),
      .global_apb_rsp  (global_apb_rsp),
      .us_apb_rsp      (us_apb_rsp),
      .ds_apb_rsp      (ds_apb_rsp),
      .diag_apb_rsp    (diag_apb_rsp)
  );

  // Upstream block
  gmb_vec_ctl_dir #(
      .UPSTREAM(1'b1)
  ) u_us (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_access         (apb_access),
      .apb_dir_valid      (apb_us_valid),
      .dir_apb_rsp        (us_apb_rsp),
      .ctl_cfg            (ctl_us_cfg),
      .ctl_live           (ctl_us_live),
      .ctl_pilot          (ctl_us_pilot),
      .ctl_flush          (ctl_us_flush),
      .buf_ctl_flush_busy (us_ctl_flush_busy),
      .buf_ctl_flush_done (us_ctl_flush_done),
      .buf_ctl_events     (us_ctl_buf_events),
      .mat_ctl_sat        (us_ctl_sat),
      .upd_ctl_drop       ('0),
      .upd_ctl_busy       (upd_ctl_busy),
      .ctl_sync_commit    (ctl_us_sync_commit),
      .ctl_sync_ref       (ctl_us_sync_ref),
      .mat_ctl_sync_ref   (us_ctl_sync_ref),
      .ctl_pat_req_valid  (ctl_us_pat_req_valid),
      .pat_ctl_req_ready  (us_ctl_pat_req_ready),
      .ctl_pat_req        (ctl_us_pat_req),
      .pat_ctl_rsp_valid  (us_ctl_pat_rsp_valid),
      .pat_ctl_rsp_data   (us_ctl_pat_rsp_data),
      .ctl_coef_req_valid (ctl_us_coef_req_valid),
      .coef_ctl_req_ready (us_ctl_coef_req_ready),
      .ctl_coef_req       (ctl_us_coef_req),
      .coef_ctl_rsp_valid (us_ctl_coef_rsp_valid),
      .coef_ctl_rsp_row   (us_ctl_coef_rsp_row),
      .ctl_clear_valid    (ctl_us_clear_valid),
      .ctl_clear          (ctl_us_clear),
      .coef_ctl_clear_busy(us_ctl_clear_busy),
      .coef_ctl_clear_done(us_ctl_clear_done),
      .dir_irq_events     (us_irq_events),
      .dir_irq_vec_refused(us_irq_vec_refused)
  );

  // Downstream block
  assign ds_err_drop = upd_ctl_events.drop_age | upd_ctl_events.drop_adapt |
      upd_ctl_events.drop_incomplete | upd_ctl_events.drop_band;

  gmb_vec_ctl_dir #(
      .UPSTREAM(1'b0)
  ) u_ds (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_access         (apb_access),
      .apb_dir_valid      (apb_ds_valid),
      .dir_apb_rsp        (ds_apb_rsp),
      .ctl_cfg            (ctl_ds_cfg),
      .ctl_live           (ctl_ds_live),
      .ctl_pilot          (ctl_ds_pilot),
      .ctl_flush          (ctl_ds_flush),
      .buf_ctl_flush_busy (ds_ctl_flush_busy),
      .buf_ctl_flush_done (ds_ctl_flush_done),
      .buf_ctl_events     (ds_ctl_buf_events),
      .mat_ctl_sat        (ds_ctl_sat),
      .upd_ctl_drop       (ds_err_drop),
      .upd_ctl_busy       (1'b0),
      .ctl_sync_commit    (ctl_ds_sync_commit),
      .ctl_sync_ref       (ctl_ds_sync_ref),
      .mat_ctl_sync_ref   (ds_ctl_sync_ref),
      .ctl_pat_req_valid  (ctl_ds_pat_req_valid),
      .pat_ctl_req_ready  (ds_ctl_pat_req_ready),
      .ctl_pat_req        (ctl_ds_pat_req),
      .pat_ctl_rsp_valid  (ds_ctl_pat_rsp_valid),
      .pat_ctl_rsp_data   (ds_ctl_pat_rsp_data),
      .ctl_coef_req_valid (ctl_ds_coef_req_valid),
      .coef_ctl_req_ready (ds_ctl_coef_req_ready),
      .ctl_coef_req       (ctl_ds_coef_req),
      .coef_ctl_rsp_valid (ds_ctl_coef_rsp_valid),
      .coef_ctl_rsp_row   (ds_ctl_coef_rsp_row),
      .ctl_clear_valid    (ctl_ds_clear_valid),
      .ctl_clear          (ctl_ds_clear),
      .coef_ctl_clear_busy(ds_ctl_clear_busy),
      .coef_ctl_clear_done(ds_ctl_clear_done),
      .dir_irq_events     (ds_irq_events),
      .dir_irq_vec_refused(ds_irq_vec_refused)
  );

  // Direct-path window
  gmb_vec_ctl_diag u_diag (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_access        (apb_access),
      .apb_diag_valid    (apb_diag_valid),
      .diag_apb_rsp      (diag_apb_rsp),
      .ctl_diag_req_valid(ctl_diag_req_valid),
      .diag_ctl_req_ready(diag_ctl_req_ready),
      .ctl_diag_req      (ctl_diag_req),
      .diag_ctl_rsp_valid(diag_ctl_rsp_valid),
      .diag_ctl_rsp_row  (diag_ctl_rsp_row)
  );

  // Interrupt events
  assign irq_event = {ds_irq_events, us_irq_events};
  assign irq_event2 = {
    upd_ctl_events.sync_done,
    ds_irq_vec_refused,
    us_irq_vec_refused,
    upd_ctl_events.sync_skip,
    ds_ctl_flush_done,
    us_ctl_flush_done,
    ds_ctl_clear_done,
    us_ctl_clear_done,
    ds_err_drop
  };

  // Global registers
  gmb_vec_ctl_global u_global (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_access      (apb_access),
      .apb_global_valid(apb_global_valid),
      .global_apb_rsp  (global_apb_rsp),
      .irq_event       (irq_event),
      .irq_event2      (irq_event2),
      .upd_ctl_events  (upd_ctl_events),
      .irq             (irq)
  );

endmodule
