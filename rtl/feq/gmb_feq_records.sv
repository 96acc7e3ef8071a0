// Timing record store, one FIFO per line
//
// A line can have four committed symbols in the buffer and a full descriptor
// FIFO on the way back, and each may have written its record, so every line
// keeps that many. Writes are never refused, and an overflow is a checker
// failure.

module gmb_feq_records
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter int unsigned NUM_LINES  = 1,
    parameter int unsigned DESC_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                            rec_feq_valid,
    input gmb_timing_rec_t                 rec_feq_rec,
    input logic            [NUM_LINES-1:0] rec_flush,

    input  logic         [LineWidth-1:0] rec_line,
    output logic                         rec_head_valid,
    output gmb_feq_rec_t                 rec_head,
    input  logic                         rec_pop,
    output logic         [NUM_LINES-1:0] rec_overflow
);

  localparam int unsigned CommittedMax = 4;
  localparam int unsigned RecordsPerLine = CommittedMax + DESC_DEPTH;
  localparam int unsigned FillWidth = $clog2(RecordsPerLine + 1);

  gmb_feq_rec_t                 record_in;
  logic         [NUM_LINES-1:0] line_write;
  logic         [NUM_LINES-1:0] line_ready;
  logic         [NUM_LINES-1:0] line_valid;
  logic         [NUM_LINES-1:0] line_pop;
  gmb_feq_rec_t [NUM_LINES-1:0] line_head;
  logic         [FillWidth-1:0] unused_fill[NUM_LINES];

  assign record_in.gen   = rec_feq_rec.gen;
  assign record_in.seq   = rec_feq_rec.seq;
  assign record_in.slope = rec_feq_rec.slope;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    assign line_write[line]   = rec_feq_valid && (rec_feq_rec.line == LineWidth'(line))
        && !rec_flush[line];
    assign line_pop[line] = rec_pop && (rec_line == LineWidth'(line));
    assign rec_overflow[line] = line_write[line] && !line_ready[line];

    gmb_fifo #(
        .WIDTH(RecWidth),
        .DEPTH(RecordsPerLine)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (rec_flush[line]),
        .in_valid (line_write[line]),
        .in_ready (line_ready[line]),
        .in_data  (record_in),
        .out_valid(line_valid[line]),
        .out_ready(line_pop[line]),
        .out_data (line_head[line]),
        .fill     (unused_fill[line])
    );
  end

  // Head of the line in question
  always_comb begin
    rec_head_valid = 1'b0;
    rec_head       = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (rec_line == LineWidth'(line)) begin
        rec_head_valid = line_valid[line];
        rec_head       = line_head[line];
      end
    end
  end

endmodule
