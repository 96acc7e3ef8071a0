// Gambrel-VX vectoring block: upstream canceller and downstream precoder
//
// Each direction buffers symbols until every vectored line has delivered its
// member of a set, then its matrix sends the members in arrival order with
// the other lines' crosstalk removed. Upstream sync sets leave their errors
// for the update unit, which adapts both directions' coefficients in the
// stores' free cycles, downstream from the CPEs' reports on s_err.

module gmb_vec
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    input  logic                        s_us_tvalid,
    output logic                        s_us_tready,
    input  logic [2*VecUsPartWidth-1:0] s_us_tdata,
    input  logic [    VecLineWidth-1:0] s_us_tid,
    input  logic [  VecUsUserWidth-1:0] s_us_tuser,
    input  logic                        s_us_tlast,

    output logic                        m_us_tvalid,
    input  logic                        m_us_tready,
    output logic [2*VecUsPartWidth-1:0] m_us_tdata,
    output logic [    VecLineWidth-1:0] m_us_tid,
    output logic [  VecUsUserWidth-1:0] m_us_tuser,
    output logic                        m_us_tlast,

    input  logic                        s_ds_tvalid,
    output logic                        s_ds_tready,
    input  logic [2*VecDsPartWidth-1:0] s_ds_tdata,
    input  logic [    VecLineWidth-1:0] s_ds_tid,
    input  logic [  VecDsUserWidth-1:0] s_ds_tuser,
    input  logic                        s_ds_tlast,

    output logic                        m_ds_tvalid,
    input  logic                        m_ds_tready,
    output logic [2*VecDsPartWidth-1:0] m_ds_tdata,
    output logic [    VecLineWidth-1:0] m_ds_tid,
    output logic [  VecDsUserWidth-1:0] m_ds_tuser,
    output logic                        m_ds_tlast,

    input  logic                         s_err_tvalid,
    output logic                         s_err_tready,
    input  logic [2*VecErrPartWidth-1:0] s_err_tdata,
    input  logic [     VecLineWidth-1:0] s_err_tid,
    input  logic [  VecErrUserWidth-1:0] s_err_tuser,
    input  logic                         s_err_tlast,

    output logic irq
);

  logic rst_sync_n;

  // Configuration
  gmb_vec_cfg_t ctl_us_cfg;
  gmb_vec_cfg_t ctl_ds_cfg;
  gmb_vec_live_t ctl_us_live;
  gmb_vec_live_t ctl_ds_live;
  gmb_vec_pilot_t ctl_us_pilot;
  gmb_vec_pilot_t ctl_ds_pilot;

  // Buffers to matrices
  logic us_buf_mat_sym_valid;
  logic us_mat_buf_sym_ready;
  gmb_vec_sym_t us_buf_mat_sym;
  logic us_mat_buf_rd_valid;
  logic [VecToneWidth-1:0] us_mat_buf_rd_tone;
  logic us_mat_buf_rd_last;
  logic [VecLines-1:0][2*VecUsPartWidth-1:0] us_buf_mat_rd_data;
  logic [VecFlushDropWidth-1:0] us_mat_buf_flush_drop;
  logic us_mat_buf_out_idle;

  logic ds_buf_mat_sym_valid;
  logic ds_mat_buf_sym_ready;
  gmb_vec_sym_t ds_buf_mat_sym;
  logic ds_mat_buf_rd_valid;
  logic [VecToneWidth-1:0] ds_mat_buf_rd_tone;
  logic ds_mat_buf_rd_last;
  logic [VecLines-1:0][2*VecDsPartWidth-1:0] ds_buf_mat_rd_data;
  logic [VecFlushDropWidth-1:0] ds_mat_buf_flush_drop;
  logic ds_mat_buf_out_idle;

  // Buffer commands and events
  logic ctl_us_flush;
  logic us_ctl_flush_busy;
  logic us_ctl_flush_done;
  gmb_vec_buf_events_t us_ctl_buf_events;
  logic ctl_ds_flush;
  logic ds_ctl_flush_busy;
  logic ds_ctl_flush_done;
  gmb_vec_buf_events_t ds_ctl_buf_events;

  // Matrices to stores
  logic us_mat_coef_rd_valid;
  logic [VecRowAddrWidth-1:0] us_mat_coef_rd_row;
  logic [VecRowWidth-1:0] us_coef_mat_rd_data;
  logic ds_mat_coef_rd_valid;
  logic [VecRowAddrWidth-1:0] ds_mat_coef_rd_row;
  logic [VecRowWidth-1:0] ds_coef_mat_rd_data;
  logic mat_diag_rd_valid;
  logic [VecRowAddrWidth-1:0] mat_diag_rd_row;
  gmb_vec_diag_row_t diag_mat_rd_data;

  // Upstream sync errors
  logic mat_upd_err_valid;
  logic [VecRowAddrWidth-1:0] mat_upd_err_row;
  logic [VecSyncErrWidth-1:0] mat_upd_err_data;
  logic mat_upd_done_valid;
  gmb_vec_sync_done_t mat_upd_done;
  logic upd_mat_busy;

  // Downstream sync table
  logic [VecSeqWidth-1:0] upd_sync_rd_count;
  gmb_vec_sync_entry_t sync_upd_entry;

  // Pattern reads and windows
  logic upd_us_pat_rd_valid;
  logic us_upd_pat_rd_ready;
  logic [VecToneWidth-1:0] upd_us_pat_rd_tone;
  logic us_upd_pat_rsp_valid;
  logic [VecPatternWidth-1:0] us_upd_pat_rsp_data;
  logic upd_ds_pat_rd_valid;
  logic ds_upd_pat_rd_ready;
  logic [VecToneWidth-1:0] upd_ds_pat_rd_tone;
  logic ds_upd_pat_rsp_valid;
  logic [VecPatternWidth-1:0] ds_upd_pat_rsp_data;

  logic ctl_us_pat_req_valid;
  logic us_ctl_pat_req_ready;
  gmb_vec_pat_req_t ctl_us_pat_req;
  logic us_ctl_pat_rsp_valid;
  logic [VecPatternWidth-1:0] us_ctl_pat_rsp_data;
  logic ctl_ds_pat_req_valid;
  logic ds_ctl_pat_req_ready;
  gmb_vec_pat_req_t ctl_ds_pat_req;
  logic ds_ctl_pat_rsp_valid;
  logic [VecPatternWidth-1:0] ds_ctl_pat_rsp_data;

  // Sync references and saturation
  logic ctl_us_sync_commit;
  gmb_vec_sync_ref_t ctl_us_sync_ref;
  gmb_vec_sync_ref_t us_ctl_sync_ref;
  logic ctl_ds_sync_commit;
  gmb_vec_sync_ref_t ctl_ds_sync_ref;
  gmb_vec_sync_ref_t ds_ctl_sync_ref;
  gmb_vec_mask_t us_ctl_sat;
  gmb_vec_mask_t ds_ctl_sat;

  // Store changes
  logic upd_us_coef_req_valid;
  logic us_upd_coef_req_ready;
  gmb_vec_coef_req_t upd_us_coef_req;
  logic upd_ds_coef_req_valid;
  logic ds_upd_coef_req_ready;
  gmb_vec_coef_req_t upd_ds_coef_req;
  logic upd_diag_req_valid;
  logic diag_upd_req_ready;
  gmb_vec_diag_req_t upd_diag_req;
  logic diag_upd_rsp_valid;
  gmb_vec_diag_row_t diag_upd_rsp_row;

  logic ctl_us_coef_req_valid;
  logic us_ctl_coef_req_ready;
  gmb_vec_coef_req_t ctl_us_coef_req;
  logic us_ctl_coef_rsp_valid;
  logic [VecRowWidth-1:0] us_ctl_coef_rsp_row;
  logic ctl_us_clear_valid;
  gmb_vec_clear_t ctl_us_clear;
  gmb_vec_mask_t us_ctl_clear_busy;
  logic us_ctl_clear_done;
  logic ctl_ds_coef_req_valid;
  logic ds_ctl_coef_req_ready;
  gmb_vec_coef_req_t ctl_ds_coef_req;
  logic ds_ctl_coef_rsp_valid;
  logic [VecRowWidth-1:0] ds_ctl_coef_rsp_row;
  logic ctl_ds_clear_valid;
  gmb_vec_clear_t ctl_ds_clear;
  gmb_vec_mask_t ds_ctl_clear_busy;
  logic ds_ctl_clear_done;

  logic ctl_diag_req_valid;
  logic diag_ctl_req_ready;
  gmb_vec_diag_req_t ctl_diag_req;
  logic diag_ctl_rsp_valid;
  gmb_vec_diag_row_t diag_ctl_rsp_row;

  gmb_vec_upd_events_t upd_ctl_events;
  logic upd_ctl_busy;

  // Downstream ports that its matrix and store do not use
  gmb_vec_sync_entry_t us_sync_entry_unused;
  logic [VecSyncErrWidth-1:0] ds_mat_upd_err_data_unused;
  logic ds_mat_upd_err_valid_unused;
  logic [VecRowAddrWidth-1:0] ds_mat_upd_err_row_unused;
  logic ds_mat_upd_done_valid_unused;
  gmb_vec_sync_done_t ds_mat_upd_done_unused;
  logic ds_mat_diag_rd_valid_unused;
  logic [VecRowAddrWidth-1:0] ds_mat_diag_rd_row_unused;
  gmb_vec_diag_row_t ds_diag_mat_rd_data_unused;
  logic ds_diag_upd_req_ready_unused;
  logic ds_diag_upd_rsp_valid_unused;
  gmb_vec_diag_row_t ds_diag_upd_rsp_row_unused;
  logic ds_diag_ctl_req_ready_unused;
  logic ds_diag_ctl_rsp_valid_unused;
  gmb_vec_diag_row_t ds_diag_ctl_rsp_row_unused;

  // Reset
  gmb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Control
  gmb_vec_ctl u_ctl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .irq                  (irq),
      .ctl_us_cfg           (ctl_us_cfg),
      .ctl_ds_cfg           (ctl_ds_cfg),
      .ctl_us_live          (ctl_us_live),
      .ctl_ds_live          (ctl_ds_live),
      .ctl_us_pilot         (ctl_us_pilot),
      .ctl_ds_pilot         (ctl_ds_pilot),
      .ctl_us_flush         (ctl_us_flush),
      .us_ctl_flush_busy    (us_ctl_flush_busy),
      .us_ctl_flush_done    (us_ctl_flush_done),
      .us_ctl_buf_events    (us_ctl_buf_events),
      .ctl_ds_flush         (ctl_ds_flush),
      .ds_ctl_flush_busy    (ds_ctl_flush_busy),
      .ds_ctl_flush_done    (ds_ctl_flush_done),
      .ds_ctl_buf_events    (ds_ctl_buf_events),
      .us_ctl_sat           (us_ctl_sat),
      .ds_ctl_sat           (ds_ctl_sat),
      .ctl_us_sync_commit   (ctl_us_sync_commit),
      .ctl_us_sync_ref      (ctl_us_sync_ref),
      .us_ctl_sync_ref      (us_ctl_sync_ref),
      .ctl_ds_sync_commit   (ctl_ds_sync_commit),
      .ctl_ds_sync_ref      (ctl_ds_sync_ref),
      .ds_ctl_sync_ref      (ds_ctl_sync_ref),
      .ctl_us_pat_req_valid (ctl_us_pat_req_valid),
      .us_ctl_pat_req_ready (us_ctl_pat_req_ready),
      .ctl_us_pat_req       (ctl_us_pat_req),
      .us_ctl_pat_rsp_valid (us_ctl_pat_rsp_valid),
      .us_ctl_pat_rsp_data  (us_ctl_pat_rsp_data),
      .ctl_ds_pat_req_valid (ctl_ds_pat_req_valid),
      .ds_ctl_pat_req_ready (ds_ctl_pat_req_ready),
      .ctl_ds_pat_req       (ctl_ds_pat_req),
      .ds_ctl_pat_rsp_valid (ds_ctl_pat_rsp_valid),
      .ds_ctl_pat_rsp_data  (ds_ctl_pat_rsp_data),
      .ctl_us_coef_req_valid(ctl_us_coef_req_valid),
      .us_ctl_coef_req_ready(us_ctl_coef_req_ready),
      .ctl_us_coef_req      (ctl_us_coef_req),
      .us_ctl_coef_rsp_valid(us_ctl_coef_rsp_valid),
      .us_ctl_coef_rsp_row  (us_ctl_coef_rsp_row),
      .ctl_us_clear_valid   (ctl_us_clear_valid),
      .ctl_us_clear         (ctl_us_clear),
      .us_ctl_clear_busy    (us_ctl_clear_busy),
      .us_ctl_clear_done    (us_ctl_clear_done),
      .ctl_ds_coef_req_valid(ctl_ds_coef_req_valid),
      .ds_ctl_coef_req_ready(ds_ctl_coef_req_ready),
      .ctl_ds_coef_req      (ctl_ds_coef_req),
      .ds_ctl_coef_rsp_valid(ds_ctl_coef_rsp_valid),
      .ds_ctl_coef_rsp_row  (ds_ctl_coef_rsp_row),
      .ctl_ds_clear_valid   (ctl_ds_clear_valid),
      .ctl_ds_clear         (ctl_ds_clear),
      .ds_ctl_clear_busy    (ds_ctl_clear_busy),
      .ds_ctl_clear_done    (ds_ctl_clear_done),
      .ctl_diag_req_valid   (ctl_diag_req_valid),
      .diag_ctl_req_ready   (diag_ctl_req_ready),
      .ctl_diag_req         (ctl_diag_req),
      .diag_ctl_rsp_valid   (diag_ctl_rsp_valid),
      .diag_ctl_rsp_row     (diag_ctl_rsp_row),
      .upd_ctl_events       (upd_ctl_events),
      .upd_ctl_busy         (upd_ctl_busy)
  );

  // Upstream buffer, matrix and store
  gmb_vec_buffer #(
      .PART_WIDTH(VecUsPartWidth),
      .USER_WIDTH(VecUsUserWidth),
      .HAS_REF   (1'b1)
  ) u_us_buffer (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_tvalid          (s_us_tvalid),
      .s_tready          (s_us_tready),
      .s_tdata           (s_us_tdata),
      .s_tid             (s_us_tid),
      .s_tuser           (s_us_tuser),
      .s_tlast           (s_us_tlast),
      .ctl_buf_cfg       (ctl_us_cfg),
      .ctl_buf_live      (ctl_us_live),
      .ctl_buf_flush     (ctl_us_flush),
      .buf_ctl_flush_busy(us_ctl_flush_busy),
      .buf_ctl_flush_done(us_ctl_flush_done),
      .buf_mat_sym_valid (us_buf_mat_sym_valid),
      .mat_buf_sym_ready (us_mat_buf_sym_ready),
      .buf_mat_sym       (us_buf_mat_sym),
      .mat_buf_rd_valid  (us_mat_buf_rd_valid),
      .mat_buf_rd_tone   (us_mat_buf_rd_tone),
      .mat_buf_rd_last   (us_mat_buf_rd_last),
      .buf_mat_rd_data   (us_buf_mat_rd_data),
      .mat_buf_flush_drop(us_mat_buf_flush_drop),
      .mat_buf_out_idle  (us_mat_buf_out_idle),
      .buf_ctl_events    (us_ctl_buf_events)
  );

  gmb_vec_matrix #(
      .PART_WIDTH(VecUsPartWidth),
      .USER_WIDTH(VecUsUserWidth),
      .UPSTREAM  (1'b1)
  ) u_us_matrix (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .buf_mat_sym_valid  (us_buf_mat_sym_valid),
      .mat_buf_sym_ready  (us_mat_buf_sym_ready),
      .buf_mat_sym        (us_buf_mat_sym),
      .mat_buf_rd_valid   (us_mat_buf_rd_valid),
      .mat_buf_rd_tone    (us_mat_buf_rd_tone),
      .mat_buf_rd_last    (us_mat_buf_rd_last),
      .buf_mat_rd_data    (us_buf_mat_rd_data),
      .ctl_mat_flush      (ctl_us_flush),
      .mat_buf_flush_drop (us_mat_buf_flush_drop),
      .mat_buf_out_idle   (us_mat_buf_out_idle),
      .m_tvalid           (m_us_tvalid),
      .m_tready           (m_us_tready),
      .m_tdata            (m_us_tdata),
      .m_tid              (m_us_tid),
      .m_tuser            (m_us_tuser),
      .m_tlast            (m_us_tlast),
      .mat_coef_rd_valid  (us_mat_coef_rd_valid),
      .mat_coef_rd_row    (us_mat_coef_rd_row),
      .coef_mat_rd_data   (us_coef_mat_rd_data),
      .mat_diag_rd_valid  (mat_diag_rd_valid),
      .mat_diag_rd_row    (mat_diag_rd_row),
      .diag_mat_rd_data   (diag_mat_rd_data),
      .mat_upd_err_valid  (mat_upd_err_valid),
      .mat_upd_err_row    (mat_upd_err_row),
      .mat_upd_err_data   (mat_upd_err_data),
      .mat_upd_done_valid (mat_upd_done_valid),
      .mat_upd_done       (mat_upd_done),
      .upd_mat_busy       (upd_mat_busy),
      .upd_sync_rd_count  ('0),
      .sync_upd_entry     (us_sync_entry_unused),
      .upd_pat_rd_valid   (upd_us_pat_rd_valid),
      .pat_upd_rd_ready   (us_upd_pat_rd_ready),
      .upd_pat_rd_tone    (upd_us_pat_rd_tone),
      .pat_upd_rsp_valid  (us_upd_pat_rsp_valid),
      .pat_upd_rsp_data   (us_upd_pat_rsp_data),
      .ctl_mat_live       (ctl_us_live),
      .ctl_mat_pilot      (ctl_us_pilot),
      .ctl_mat_sync_commit(ctl_us_sync_commit),
      .ctl_mat_sync_ref   (ctl_us_sync_ref),
      .mat_ctl_sync_ref   (us_ctl_sync_ref),
      .ctl_pat_req_valid  (ctl_us_pat_req_valid),
      .pat_ctl_req_ready  (us_ctl_pat_req_ready),
      .ctl_pat_req        (ctl_us_pat_req),
      .pat_ctl_rsp_valid  (us_ctl_pat_rsp_valid),
      .pat_ctl_rsp_data   (us_ctl_pat_rsp_data),
      .mat_ctl_sat        (us_ctl_sat)
  );

  gmb_vec_coef #(
      .UPSTREAM(1'b1)
  ) u_us_coef (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .mat_coef_rd_valid   (us_mat_coef_rd_valid),
      .mat_coef_rd_row     (us_mat_coef_rd_row),
      .coef_mat_rd_data    (us_coef_mat_rd_data),
      .upd_coef_req_valid  (upd_us_coef_req_valid),
      .coef_upd_req_ready  (us_upd_coef_req_ready),
      .upd_coef_req        (upd_us_coef_req),
      .ctl_coef_req_valid  (ctl_us_coef_req_valid),
      .coef_ctl_req_ready  (us_ctl_coef_req_ready),
      .ctl_coef_req        (ctl_us_coef_req),
      .coef_ctl_rsp_valid  (us_ctl_coef_rsp_valid),
      .coef_ctl_rsp_row    (us_ctl_coef_rsp_row),
      .ctl_coef_clear_valid(ctl_us_clear_valid),
      .ctl_coef_clear      (ctl_us_clear),
      .coef_ctl_clear_busy (us_ctl_clear_busy),
      .coef_ctl_clear_done (us_ctl_clear_done),
      .mat_diag_rd_valid   (mat_diag_rd_valid),
      .mat_diag_rd_row     (mat_diag_rd_row),
      .diag_mat_rd_data    (diag_mat_rd_data),
      .upd_diag_req_valid  (upd_diag_req_valid),
      .diag_upd_req_ready  (diag_upd_req_ready),
      .upd_diag_req        (upd_diag_req),
      .diag_upd_rsp_valid  (diag_upd_rsp_valid),
      .diag_upd_rsp_row    (diag_upd_rsp_row),
      .ctl_diag_req_valid  (ctl_diag_req_valid),
      .diag_ctl_req_ready  (diag_ctl_req_ready),
      .ctl_diag_req        (ctl_diag_req),
      .diag_ctl_rsp_valid  (diag_ctl_rsp_valid),
      .diag_ctl_rsp_row    (diag_ctl_rsp_row)
  );

  // Downstream buffer, matrix and store
  gmb_vec_buffer #(
      .PART_WIDTH(VecDsPartWidth),
      .USER_WIDTH(VecDsUserWidth),
      .HAS_REF   (1'b0)
  ) u_ds_buffer (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_tvalid          (s_ds_tvalid),
      .s_tready          (s_ds_tready),
      .s_tdata           (s_ds_tdata),
      .s_tid             (s_ds_tid),
      .s_tuser           (s_ds_tuser),
      .s_tlast           (s_ds_tlast),
      .ctl_buf_cfg       (ctl_ds_cfg),
      .ctl_buf_live      (ctl_ds_live),
      .ctl_buf_flush     (ctl_ds_flush),
      .buf_ctl_flush_busy(ds_ctl_flush_busy),
      .buf_ctl_flush_done(ds_ctl_flush_done),
      .buf_mat_sym_valid (ds_buf_mat_sym_valid),
      .mat_buf_sym_ready (ds_mat_buf_sym_ready),
      .buf_mat_sym       (ds_buf_mat_sym),
      .mat_buf_rd_valid  (ds_mat_buf_rd_valid),
      .mat_buf_rd_tone   (ds_mat_buf_rd_tone),
      .mat_buf_rd_last   (ds_mat_buf_rd_last),
      .buf_mat_rd_data   (ds_buf_mat_rd_data),
      .mat_buf_flush_drop(ds_mat_buf_flush_drop),
      .mat_buf_out_idle  (ds_mat_buf_out_idle),
      .buf_ctl_events    (ds_ctl_buf_events)
  );

  gmb_vec_matrix #(
      .PART_WIDTH(VecDsPartWidth),
      .USER_WIDTH(VecDsUserWidth),
      .UPSTREAM  (1'b0)
  ) u_ds_matrix (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .buf_mat_sym_valid  (ds_buf_mat_sym_valid),
      .mat_buf_sym_ready  (ds_mat_buf_sym_ready),
      .buf_mat_sym        (ds_buf_mat_sym),
      .mat_buf_rd_valid   (ds_mat_buf_rd_valid),
      .mat_buf_rd_tone    (ds_mat_buf_rd_tone),
      .mat_buf_rd_last    (ds_mat_buf_rd_last),
      .buf_mat_rd_data    (ds_buf_mat_rd_data),
      .ctl_mat_flush      (ctl_ds_flush),
      .mat_buf_flush_drop (ds_mat_buf_flush_drop),
      .mat_buf_out_idle   (ds_mat_buf_out_idle),
      .m_tvalid           (m_ds_tvalid),
      .m_tready           (m_ds_tready),
      .m_tdata            (m_ds_tdata),
      .m_tid              (m_ds_tid),
      .m_tuser            (m_ds_tuser),
      .m_tlast            (m_ds_tlast),
      .mat_coef_rd_valid  (ds_mat_coef_rd_valid),
      .mat_coef_rd_row    (ds_mat_coef_rd_row),
      .coef_mat_rd_data   (ds_coef_mat_rd_data),
      .mat_diag_rd_valid  (ds_mat_diag_rd_valid_unused),
      .mat_diag_rd_row    (ds_mat_diag_rd_row_unused),
      .diag_mat_rd_data   ('0),
      .mat_upd_err_valid  (ds_mat_upd_err_valid_unused),
      .mat_upd_err_row    (ds_mat_upd_err_row_unused),
      .mat_upd_err_data   (ds_mat_upd_err_data_unused),
      .mat_upd_done_valid (ds_mat_upd_done_valid_unused),
      .mat_upd_done       (ds_mat_upd_done_unused),
      .upd_mat_busy       (1'b0),
      .upd_sync_rd_count  (upd_sync_rd_count),
      .sync_upd_entry     (sync_upd_entry),
      .upd_pat_rd_valid   (upd_ds_pat_rd_valid),
      .pat_upd_rd_ready   (ds_upd_pat_rd_ready),
      .upd_pat_rd_tone    (upd_ds_pat_rd_tone),
      .pat_upd_rsp_valid  (ds_upd_pat_rsp_valid),
      .pat_upd_rsp_data   (ds_upd_pat_rsp_data),
      .ctl_mat_live       (ctl_ds_live),
      .ctl_mat_pilot      (ctl_ds_pilot),
      .ctl_mat_sync_commit(ctl_ds_sync_commit),
      .ctl_mat_sync_ref   (ctl_ds_sync_ref),
      .mat_ctl_sync_ref   (ds_ctl_sync_ref),
      .ctl_pat_req_valid  (ctl_ds_pat_req_valid),
      .pat_ctl_req_ready  (ds_ctl_pat_req_ready),
      .ctl_pat_req        (ctl_ds_pat_req),
      .pat_ctl_rsp_valid  (ds_ctl_pat_rsp_valid),
      .pat_ctl_rsp_data   (ds_ctl_pat_rsp_data),
      .mat_ctl_sat        (ds_ctl_sat)
  );

  gmb_vec_coef #(
      .UPSTREAM(1'b0)
  ) u_ds_coef (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .mat_coef_rd_valid   (ds_mat_coef_rd_valid),
      .mat_coef_rd_row     (ds_mat_coef_rd_row),
      .coef_mat_rd_data    (ds_coef_mat_rd_data),
      .upd_coef_req_valid  (upd_ds_coef_req_valid),
      .coef_upd_req_ready  (ds_upd_coef_req_ready),
      .upd_coef_req        (upd_ds_coef_req),
      .ctl_coef_req_valid  (ctl_ds_coef_req_valid),
      .coef_ctl_req_ready  (ds_ctl_coef_req_ready),
      .ctl_coef_req        (ctl_ds_coef_req),
      .coef_ctl_rsp_valid  (ds_ctl_coef_rsp_valid),
      .coef_ctl_rsp_row    (ds_ctl_coef_rsp_row),
      .ctl_coef_clear_valid(ctl_ds_clear_valid),
      .ctl_coef_clear      (ctl_ds_clear),
      .coef_ctl_clear_busy (ds_ctl_clear_busy),
      .coef_ctl_clear_done (ds_ctl_clear_done),
      .mat_diag_rd_valid   (1'b0),
      .mat_diag_rd_row     ('0),
      .diag_mat_rd_data    (ds_diag_mat_rd_data_unused),
      .upd_diag_req_valid  (1'b0),
      .diag_upd_req_ready  (ds_diag_upd_req_ready_unused),
      .upd_diag_req        ('0),
      .diag_upd_rsp_valid  (ds_diag_upd_rsp_valid_unused),
      .diag_upd_rsp_row    (ds_diag_upd_rsp_row_unused),
      .ctl_diag_req_valid  (1'b0),
      .diag_ctl_req_ready  (ds_diag_ctl_req_ready_unused),
      .ctl_diag_req        ('0),
      .diag_ctl_rsp_valid  (ds_diag_ctl_rsp_valid_unused),
      .diag_ctl_rsp_row    (ds_diag_ctl_rsp_row_unused)
  );

  // Update unit
  gmb_vec_update u_update (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_err_tvalid         (s_err_tvalid),
      .s_err_tready         (s_err_tready),
      .s_err_tdata          (s_err_tdata),
      .s_err_tid            (s_err_tid),
      .s_err_tuser          (s_err_tuser),
      .s_err_tlast          (s_err_tlast),
      .ctl_upd_us_live      (ctl_us_live),
      .ctl_upd_ds_live      (ctl_ds_live),
      .ctl_upd_us_pilot     (ctl_us_pilot),
      .ctl_upd_ds_pilot     (ctl_ds_pilot),
      .upd_sync_rd_count    (upd_sync_rd_count),
      .sync_upd_entry       (sync_upd_entry),
      .ds_upd_sync_ref      (ds_ctl_sync_ref),
      .upd_us_pat_rd_valid  (upd_us_pat_rd_valid),
      .us_upd_pat_rd_ready  (us_upd_pat_rd_ready),
      .upd_us_pat_rd_tone   (upd_us_pat_rd_tone),
      .us_upd_pat_rsp_valid (us_upd_pat_rsp_valid),
      .us_upd_pat_rsp_data  (us_upd_pat_rsp_data),
      .upd_ds_pat_rd_valid  (upd_ds_pat_rd_valid),
      .ds_upd_pat_rd_ready  (ds_upd_pat_rd_ready),
      .upd_ds_pat_rd_tone   (upd_ds_pat_rd_tone),
      .ds_upd_pat_rsp_valid (ds_upd_pat_rsp_valid),
      .ds_upd_pat_rsp_data  (ds_upd_pat_rsp_data),
      .mat_upd_err_valid    (mat_upd_err_valid),
      .mat_upd_err_row      (mat_upd_err_row),
      .mat_upd_err_data     (mat_upd_err_data),
      .mat_upd_done_valid   (mat_upd_done_valid),
      .mat_upd_done         (mat_upd_done),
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
      .diag_upd_rsp_row     (diag_upd_rsp_row),
      .upd_ctl_events       (upd_ctl_events),
      .upd_ctl_busy         (upd_ctl_busy)
  );

endmodule
