// Proof harness for the fate of downstream report samples

module gmb_vec_update_formal
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned FillWidth   = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned ShadowDepth = QUEUE_DEPTH + 2,
    localparam int unsigned ShadowWidth = $clog2(ShadowDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                         s_err_tvalid,
    input logic [2*VecErrPartWidth-1:0] s_err_tdata,
    input logic [     VecLineWidth-1:0] s_err_tid,
    input logic [  VecErrUserWidth-1:0] s_err_tuser,

    input gmb_vec_live_t       ctl_upd_ds_live,
    input gmb_vec_sync_entry_t sync_upd_entry,
    input gmb_vec_sync_ref_t   ds_upd_sync_ref,

    input logic                       ds_upd_pat_rd_ready,
    input logic [VecPatternWidth-1:0] ds_upd_pat_rsp_data,
    input logic                       ds_upd_coef_req_ready
);

  logic                                 s_err_tready;
  logic              [ VecSeqWidth-1:0] upd_sync_rd_count;
  logic                                 upd_ds_pat_rd_valid;
  logic              [VecToneWidth-1:0] upd_ds_pat_rd_tone;
  logic                                 ds_upd_pat_rsp_valid;
  logic                                 upd_ds_coef_req_valid;
  gmb_vec_coef_req_t                    upd_ds_coef_req;
  gmb_vec_mask_t                        report_applied;
  gmb_vec_mask_t                        report_drop_age;
  gmb_vec_mask_t                        report_drop_adapt;
  gmb_vec_mask_t                        report_drop_incomplete;
  gmb_vec_mask_t                        report_drop_band;
  logic              [   FillWidth-1:0] report_queue_fill;
  logic                                 report_busy;

  // Pilot bits play no part in a sample's fate
  gmb_vec_update_ds #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_ds (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_err_tvalid          (s_err_tvalid),
      .s_err_tready          (s_err_tready),
      .s_err_tdata           (s_err_tdata),
      .s_err_tid             (s_err_tid),
      .s_err_tuser           (s_err_tuser),
      .ctl_upd_ds_live       (ctl_upd_ds_live),
      .ctl_upd_ds_pilot      ('0),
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

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // Pattern RAM answers the cycle after it takes a read
  logic pattern_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_rsp_q <= 1'b0;
    end else begin
      pattern_rsp_q <= upd_ds_pat_rd_valid && ds_upd_pat_rd_ready;
    end
  end

  assign ds_upd_pat_rsp_valid = pattern_rsp_q;

  always_comb begin
    if (!rst_n) begin
      assume (!ds_upd_pat_rd_ready && !ds_upd_coef_req_ready);
    end
  end

  // Outcome of this cycle
  gmb_vec_mask_t       outcome;
  logic                outcome_any;
  logic                outcome_single;
  logic          [3:0] outcome_kinds;

  assign outcome = report_applied | report_drop_age | report_drop_adapt
      | report_drop_incomplete | report_drop_band;
  assign outcome_any = (outcome != '0);
  assign outcome_single = ((outcome & (outcome - 1'b1)) == '0);
  assign outcome_kinds = 4'((report_applied != '0)) + 4'((report_drop_age != '0))
      + 4'((report_drop_adapt != '0)) + 4'((report_drop_incomplete != '0))
      + 4'((report_drop_band != '0));

  // Lines of the samples taken and not yet judged, oldest first
  logic [ShadowDepth-1:0][VecLineWidth-1:0] shadow_line_q;
  logic [ShadowWidth-1:0]                   shadow_fill_q;
  logic                                     take;

  assign take = s_err_tvalid && s_err_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fill_q <= '0;
    end else begin
      shadow_fill_q <= shadow_fill_q + ShadowWidth'(take) - ShadowWidth'(outcome_any);
    end
  end

  always_ff @(posedge clk) begin
    logic [ShadowDepth-1:0][VecLineWidth-1:0] lines;
    logic [ShadowWidth-1:0]                   fill;
    lines = shadow_line_q;
    fill  = shadow_fill_q;
    if (outcome_any) begin
      for (int unsigned index = 0; index + 1 < ShadowDepth; index++) begin
        lines[index] = lines[index+1];
      end
      fill = fill - 1'b1;
    end
    if (take) begin
      lines[fill] = s_err_tid;
    end
    shadow_line_q <= lines;
  end

  // Properties
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      assert (outcome_single);
      assert (outcome_kinds <= 4'd1);
      assert (32'(shadow_fill_q) == 32'(report_queue_fill) + 32'(u_ds.judge_valid_q)
              + 32'(outcome_any));
      if (outcome_any) begin
        assert (outcome == (gmb_vec_mask_t'(1) << shadow_line_q[0]));
      end
    end
  end

endmodule
