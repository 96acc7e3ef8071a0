// Timing record source: one record per committed data symbol

module gmb_ctl_rec
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                         buf_ctl_commit_valid,
    input logic         [LineWidth-1:0]                 buf_ctl_commit_line,
    input gmb_sym_tag_t                                 buf_ctl_commit_tag,
    input logic         [NUM_LINES-1:0][SlopeWidth-1:0] line_rec_slope,

    output logic            rec_feq_valid,
    output gmb_timing_rec_t rec_feq_rec
);

  logic                             commit_data;
  logic            [SlopeWidth-1:0] commit_slope;
  logic                             rec_valid_q;
  gmb_timing_rec_t                  rec_q;

  // Slope of the committing line, as it is in the commit cycle
  always_comb begin
    commit_slope = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (buf_ctl_commit_line == LineWidth'(line)) begin
        commit_slope = line_rec_slope[line];
      end
    end
  end

  assign commit_data = buf_ctl_commit_valid && !buf_ctl_commit_tag.ref_sym &&
      (32'(buf_ctl_commit_line) < NUM_LINES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= commit_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else if (commit_data) begin
      rec_q.line  <= buf_ctl_commit_line;
      rec_q.gen   <= buf_ctl_commit_tag.gen;
      rec_q.seq   <= buf_ctl_commit_tag.seq;
      rec_q.slope <= commit_slope;
    end
  end

  assign rec_feq_valid = rec_valid_q;
  assign rec_feq_rec   = rec_q;

endmodule
