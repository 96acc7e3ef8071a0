// Proof properties of the report samples, as concurrent assertions

module gmb_vec_update_formal_chk
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned FillWidth   = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned ShadowDepth = QUEUE_DEPTH + 2,
    localparam int unsigned ShadowWidth = $clog2(ShadowDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_err_tvalid,
    input logic                    s_err_tready,
    input logic [VecLineWidth-1:0] s_err_tid,

    input gmb_vec_mask_t                 report_applied,
    input gmb_vec_mask_t                 report_drop_age,
    input gmb_vec_mask_t                 report_drop_adapt,
    input gmb_vec_mask_t                 report_drop_incomplete,
    input gmb_vec_mask_t                 report_drop_band,
    input logic          [FillWidth-1:0] report_queue_fill,
    input logic                          judge_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  gmb_vec_mask_t       outcome;
  logic                outcome_any;
  logic          [2:0] outcome_kinds;

  assign outcome = report_applied | report_drop_age | report_drop_adapt
      | report_drop_incomplete | report_drop_band;
  assign outcome_any = (outcome != '0);
  assign outcome_kinds = 3'((report_applied != '0)) + 3'((report_drop_age != '0))
      + 3'((report_drop_adapt != '0)) + 3'((report_drop_incomplete != '0))
      + 3'((report_drop_band != '0));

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

  // One outcome a sample
  a_report_one_line :
  assert property ((outcome & (outcome - 1'b1)) == '0);

  a_report_one_kind :
  assert property (outcome_kinds <= 3'd1);

  a_report_none_lost :
  assert property (32'(shadow_fill_q) == 32'(report_queue_fill) + 32'(judge_valid_q)
                   + 32'(outcome_any));

  a_report_line :
  assert property (outcome_any |-> outcome == (gmb_vec_mask_t'(1) << shadow_line_q[0]));

endmodule

bind gmb_vec_update_ds gmb_vec_update_formal_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_gmb_vec_update_formal_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_err_tvalid          (s_err_tvalid),
    .s_err_tready          (s_err_tready),
    .s_err_tid             (s_err_tid),
    .report_applied        (report_applied),
    .report_drop_age       (report_drop_age),
    .report_drop_adapt     (report_drop_adapt),
    .report_drop_incomplete(report_drop_incomplete),
    .report_drop_band      (report_drop_band),
    .report_queue_fill     (report_queue_fill),
    .judge_valid_q         (judge_valid_q)
);
