// Coefficient store of one direction, with the direct-path store upstream
//
// The store keeps one 96-bit row of three off-diagonal terms per tone and row
// line. The matrix reads rows with priority, and the APB window, the update
// unit and the clear engine change them by read-modify-writes in the free
// cycles. The upstream instance also holds D and its reciprocal per line and
// tone, which take the same requests and the same clears.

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

  logic                       accept_enable_q;
  logic                       clr_coef_req_valid;
  logic                       coef_clr_req_ready;
  logic [VecRowAddrWidth-1:0] clr_coef_req_row;
  logic [       VecTerms-1:0] clr_coef_req_term_en;
  logic                       coef_clr_busy;
  logic                       clr_diag_req_valid;
  logic                       diag_clr_req_ready;
  logic [VecRowAddrWidth-1:0] clr_diag_req_row;
  logic                       diag_clr_busy;

  // Requests are taken from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  gmb_vec_coef_store u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_enable       (accept_enable_q),
      .mat_coef_rd_valid   (mat_coef_rd_valid),
      .mat_coef_rd_row     (mat_coef_rd_row),
      .coef_mat_rd_data    (coef_mat_rd_data),
      .upd_coef_req_valid  (upd_coef_req_valid),
      .coef_upd_req_ready  (coef_upd_req_ready),
      .upd_coef_req        (upd_coef_req),
      .ctl_coef_req_valid  (ctl_coef_req_valid),
      .coef_ctl_req_ready  (coef_ctl_req_ready),
      .ctl_coef_req        (ctl_coef_req),
      .coef_ctl_rsp_valid  (coef_ctl_rsp_valid),
      .coef_ctl_rsp_row    (coef_ctl_rsp_row),
      .clr_coef_req_valid  (clr_coef_req_valid),
      .coef_clr_req_ready  (coef_clr_req_ready),
      .clr_coef_req_row    (clr_coef_req_row),
      .clr_coef_req_term_en(clr_coef_req_term_en),
      .coef_clr_busy       (coef_clr_busy)
  );

  gmb_vec_coef_clear #(
      .UPSTREAM(UPSTREAM)
  ) u_clear (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_coef_clear_valid(ctl_coef_clear_valid),
      .ctl_coef_clear      (ctl_coef_clear),
      .coef_ctl_clear_busy (coef_ctl_clear_busy),
      .coef_ctl_clear_done (coef_ctl_clear_done),
      .clr_coef_req_valid  (clr_coef_req_valid),
      .coef_clr_req_ready  (coef_clr_req_ready),
      .clr_coef_req_row    (clr_coef_req_row),
      .clr_coef_req_term_en(clr_coef_req_term_en),
      .coef_clr_busy       (coef_clr_busy),
      .clr_diag_req_valid  (clr_diag_req_valid),
      .diag_clr_req_ready  (diag_clr_req_ready),
      .clr_diag_req_row    (clr_diag_req_row),
      .diag_clr_busy       (diag_clr_busy)
  );

  if (UPSTREAM) begin : g_diag
    gmb_vec_diag u_diag (
        .clk               (clk),
        .rst_n             (rst_n),
        .accept_enable     (accept_enable_q),
        .mat_diag_rd_valid (mat_diag_rd_valid),
        .mat_diag_rd_row   (mat_diag_rd_row),
        .diag_mat_rd_data  (diag_mat_rd_data),
        .upd_diag_req_valid(upd_diag_req_valid),
        .diag_upd_req_ready(diag_upd_req_ready),
        .upd_diag_req      (upd_diag_req),
        .diag_upd_rsp_valid(diag_upd_rsp_valid),
        .diag_upd_rsp_row  (diag_upd_rsp_row),
        .ctl_diag_req_valid(ctl_diag_req_valid),
        .diag_ctl_req_ready(diag_ctl_req_ready),
        .ctl_diag_req      (ctl_diag_req),
        .diag_ctl_rsp_valid(diag_ctl_rsp_valid),
        .diag_ctl_rsp_row  (diag_ctl_rsp_row),
        .clr_diag_req_valid(clr_diag_req_valid),
        .diag_clr_req_ready(diag_clr_req_ready),
        .clr_diag_req_row  (clr_diag_req_row),
        .diag_clr_busy     (diag_clr_busy)
    );
  end else begin : g_no_diag
    // Downstream has no direct-path store, so its ports are refused and quiet
    logic unused_diag;

    assign unused_diag = ^{mat_diag_rd_valid, mat_diag_rd_row, upd_diag_req_valid, upd_diag_req,
                           ctl_diag_req_valid, ctl_diag_req, clr_diag_req_valid, clr_diag_req_row};
    assign diag_mat_rd_data = '0;
    assign diag_upd_req_ready = 1'b0;
    assign diag_upd_rsp_valid = 1'b0;
    assign diag_upd_rsp_row = '0;
    assign diag_ctl_req_ready = 1'b0;
    assign diag_ctl_rsp_valid = 1'b0;
    assign diag_ctl_rsp_row = '0;
    assign diag_clr_req_ready = 1'b0;
    assign diag_clr_busy = 1'b0;
  end

endmodule
