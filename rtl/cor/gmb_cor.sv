// Correlator: TEQ training statistics for the eigen-solver
//
// The correlator taps the tagged samples before the TEQ and, per line, sums
// ryy, the cross-correlation with the reference symbol and rxx in passes of
// 40 lags. Each pass runs over whole clean training periods, after a clean
// setup period that fills the line's feed history, and its 48-bit sums are
// then added into the line's words of the correlation memory, which the
// solver and the table window read.

module gmb_cor
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned LOG2N_MAX        = 14,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    parameter  int unsigned LANES            = 8,
    localparam int unsigned RefWordWidth     = LOG2N_MAX - 1
) (
    input logic clk,
    input logic rst_n,

    // Samples before the TEQ
    input logic         tim_teq_valid,
    input gmb_in_beat_t tim_teq_beat,

    // Registers
    input  gmb_line_cmd_t [NUM_LINES-1:0] ctl_line_cmd,
    input  gmb_cor_cfg_t  [NUM_LINES-1:0] ctl_cor_cfg,
    input  logic          [NUM_LINES-1:0] ctl_cor_start,
    output logic          [NUM_LINES-1:0] cor_ctl_busy,
    output logic          [NUM_LINES-1:0] cor_ctl_done,
    output logic          [NUM_LINES-1:0] cor_ctl_saturated,

    // Reference RAM
    output logic                    cor_ref_rd_valid,
    output logic [   LineWidth-1:0] cor_ref_rd_line,
    output logic [RefWordWidth-1:0] cor_ref_rd_word,
    input  logic [            31:0] ref_cor_rd_data,

    // Solver reads
    input  logic                        slv_cor_rd_valid,
    input  logic [       LineWidth-1:0] slv_cor_rd_line,
    input  logic [CorWordAddrWidth-1:0] slv_cor_rd_addr,
    output logic [    CorWordWidth-1:0] cor_slv_rd_data,

    // Table window
    input  logic         ctl_cor_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         cor_ctl_tbl_ack,
    output gmb_tbl_rsp_t cor_ctl_tbl_rsp
);

  localparam int unsigned Groups = LANES / CorLanesPerGroup;

  logic        [   NUM_LINES-1:0]                    line_soft_reset;
  logic        [   NUM_LINES-1:0][CorJobIdWidth-1:0] seq_line_job;
  logic        [   NUM_LINES-1:0]                    seq_line_start;
  logic        [   NUM_LINES-1:0]                    seq_line_done;
  logic        [   NUM_LINES-1:0]                    mem_seq_busy;
  logic        [   NUM_LINES-1:0]                    mem_seq_job_done;
  logic        [   NUM_LINES-1:0]                    lanes_line_saturated;
  logic        [   NUM_LINES-1:0]                    mem_line_saturated;
  logic        [   NUM_LINES-1:0]                    saturated_q;
  logic        [   NUM_LINES-1:0]                    lanes_saturated_q;

  logic                                              seq_queue_valid;
  cor_entry_t                                        seq_queue_entry;
  logic        [      Groups-1:0]                    issue_item_valid;
  cor_item_t   [      Groups-1:0]                    issue_item;
  logic                                              issue_marker_valid;
  cor_marker_t                                       issue_marker;

  logic                                              lanes_mem_marker_valid;
  cor_marker_t                                       lanes_mem_marker;
  logic        [   LineWidth-1:0]                    mem_lanes_line;
  logic        [ CorLagWidth-1:0]                    mem_lanes_lag;
  logic signed [CorWordWidth-1:0]                    lanes_mem_acc;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_soft_reset
    assign line_soft_reset[line] = ctl_line_cmd[line].soft_reset;
  end

  gmb_cor_seq #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .tim_teq_valid     (tim_teq_valid),
      .tim_teq_beat      (tim_teq_beat),
      .ctl_cor_cfg       (ctl_cor_cfg),
      .ctl_cor_start     (ctl_cor_start),
      .ctl_cor_soft_reset(line_soft_reset),
      .cor_ref_rd_valid  (cor_ref_rd_valid),
      .cor_ref_rd_line   (cor_ref_rd_line),
      .cor_ref_rd_word   (cor_ref_rd_word),
      .ref_cor_rd_data   (ref_cor_rd_data),
      .mem_seq_busy      (mem_seq_busy),
      .mem_seq_job_done  (mem_seq_job_done),
      .seq_queue_valid   (seq_queue_valid),
      .seq_queue_entry   (seq_queue_entry),
      .seq_line_job      (seq_line_job),
      .seq_line_busy     (cor_ctl_busy),
      .seq_line_start    (seq_line_start),
      .seq_line_done     (seq_line_done)
  );

  gmb_cor_issue #(
      .NUM_LINES(NUM_LINES),
      .LANES    (LANES)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_queue_valid   (seq_queue_valid),
      .seq_queue_entry   (seq_queue_entry),
      .issue_item_valid  (issue_item_valid),
      .issue_item        (issue_item),
      .issue_marker_valid(issue_marker_valid),
      .issue_marker      (issue_marker)
  );

  gmb_cor_lanes #(
      .NUM_LINES(NUM_LINES),
      .LANES    (LANES)
  ) u_lanes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .issue_item_valid      (issue_item_valid),
      .issue_item            (issue_item),
      .issue_marker_valid    (issue_marker_valid),
      .issue_marker          (issue_marker),
      .seq_line_job          (seq_line_job),
      .lanes_mem_marker_valid(lanes_mem_marker_valid),
      .lanes_mem_marker      (lanes_mem_marker),
      .mem_lanes_line        (mem_lanes_line),
      .mem_lanes_lag         (mem_lanes_lag),
      .lanes_mem_acc         (lanes_mem_acc),
      .lanes_line_saturated  (lanes_line_saturated)
  );

  gmb_cor_mem #(
      .NUM_LINES(NUM_LINES)
  ) u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slv_cor_rd_valid      (slv_cor_rd_valid),
      .slv_cor_rd_line       (slv_cor_rd_line),
      .slv_cor_rd_addr       (slv_cor_rd_addr),
      .cor_slv_rd_data       (cor_slv_rd_data),
      .ctl_cor_tbl_valid     (ctl_cor_tbl_valid),
      .ctl_tbl_req           (ctl_tbl_req),
      .cor_ctl_tbl_ack       (cor_ctl_tbl_ack),
      .cor_ctl_tbl_rsp       (cor_ctl_tbl_rsp),
      .lanes_mem_marker_valid(lanes_mem_marker_valid),
      .lanes_mem_marker      (lanes_mem_marker),
      .mem_lanes_line        (mem_lanes_line),
      .mem_lanes_lag         (mem_lanes_lag),
      .lanes_mem_acc         (lanes_mem_acc),
      .seq_line_job          (seq_line_job),
      .seq_line_start        (seq_line_start),
      .mem_seq_busy          (mem_seq_busy),
      .mem_seq_job_done      (mem_seq_job_done),
      .mem_line_saturated    (mem_line_saturated)
  );

  // Sticky saturation of the job, cleared by the next start
  // A lane clamp is registered once on its way in, because the 49-bit add in
  // front of it fills the cycle. The pass write-back, which ends every job,
  // starts only after the last add, so the flag is still set before the done
  // pulse. A memory clamp comes in the cycle before that pulse and goes
  // straight in.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_saturated_q <= '0;
      saturated_q <= '0;
    end else begin
      lanes_saturated_q <= lanes_line_saturated & ~seq_line_start;
      saturated_q <= (saturated_q | lanes_saturated_q | mem_line_saturated) & ~seq_line_start;
    end
  end

  assign cor_ctl_saturated = saturated_q;
  assign cor_ctl_done = seq_line_done;

endmodule
