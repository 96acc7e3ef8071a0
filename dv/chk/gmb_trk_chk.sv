// Pilot tracker checker: no state wraps, no sample lost

module gmb_trk_chk
  import gmb_trk_pkg::*;
#(
    parameter int unsigned RESULT_WIDTH = StateWidth + 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           gz_valid,
    input logic                           gz_ready,
    input logic                           result_valid,
    input logic                           result_is_step,
    input logic signed [RESULT_WIDTH-1:0] result
);

  // The state bound is 2^47.7, so a step result must stay within 2^48
  localparam logic signed [RESULT_WIDTH-1:0] StateLimit = RESULT_WIDTH'(1) <<< 48;
  localparam logic signed [RESULT_WIDTH-1:0] BinLimit = RESULT_WIDTH'(1) <<< (BinWidth - 1);

  queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) gz_valid |-> gz_ready)
  else $error("Goertzel queue refused a kept sample");

  state_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_is_step |-> (result < StateLimit) && (result > -StateLimit))
  else $error("Goertzel state %0d beyond its bound", result);

  bin_within_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_is_step |-> (result < BinLimit) && (result >= -BinLimit))
  else $error("Goertzel bin %0d does not fit %0d bits", result, BinWidth);

  steps_seen :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result_is_step);

endmodule

bind gmb_trk_goertzel gmb_trk_chk #(
    .RESULT_WIDTH(ResultWidth)
) u_trk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gz_valid      (gz_valid),
    .gz_ready      (gz_ready),
    .result_valid  (fin_tag_s3.valid),
    .result_is_step(fin_tag_s3.op == GzOpStep),
    .result        (fin_result)
);
