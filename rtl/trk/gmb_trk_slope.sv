// Rotor slope of the pilot loop, per line
//
// The slope is the loop timing, plus the move of a period start newer than the
// update that set it, scaled from samples to 2^-32 turn per tone. The sum with
// its rounding constant and the shift take a register stage each, and the
// slope is zero until the loop has a reference.

module gmb_trk_slope
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter  int unsigned NUM_LINES      = 1,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                             start_valid,
    input logic        [LineIndexWidth-1:0] start_line,
    input logic        [      SeqWidth-1:0] start_seq,
    input logic signed [               1:0] start_move,

    input logic    [NUM_LINES-1:0]                 line_running,
    input timing_t [NUM_LINES-1:0]                 line_timing,
    input logic    [NUM_LINES-1:0][  SeqWidth-1:0] line_timing_seq,
    input logic    [NUM_LINES-1:0][Log2nWidth-1:0] line_log2n,

    output logic [NUM_LINES-1:0][SlopeWidth-1:0] trk_ctl_slope
);

  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned SlopeSumWidth = TimingWidth + 2;
  localparam timing_t OneSample = timing_t'(1) <<< SampleShift;

  logic        [     SeqWidth-1:0] period_seq_q [NUM_LINES];
  logic signed [              1:0] period_move_q[NUM_LINES];
  logic signed [SlopeSumWidth-1:0] slope_ahead_q[NUM_LINES];
  logic        [   Log2nWidth-1:0] slope_log2n_q[NUM_LINES];
  logic        [    NUM_LINES-1:0] slope_zero_q;
  logic signed [SlopeSumWidth-1:0] slope_round  [NUM_LINES];

  // Rounding constant of the right shift, none for a left shift
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      slope_round[line] = '0;
      if (line_log2n[line] > Log2nWidth'(PhaseShiftBase)) begin
        slope_round[line] = SlopeSumWidth'(1) <<< (line_log2n[line] - Log2nWidth'(PhaseShiftBase + 1));
      end
    end
  end

  // Latest period start of each line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        period_seq_q[line]  <= '0;
        period_move_q[line] <= '0;
      end
    end else if (start_valid) begin
      period_seq_q[start_line&LineMask]  <= start_seq;
      period_move_q[start_line&LineMask] <= start_move;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        slope_ahead_q[line] <= '0;
        slope_log2n_q[line] <= '0;
      end
      slope_zero_q  <= '1;
      trk_ctl_slope <= '0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        slope_ahead_q[line] <= SlopeSumWidth'(line_timing[line]) +
            ((period_seq_q[line] != line_timing_seq[line]) ?
             SlopeSumWidth'(period_move_q[line]) * SlopeSumWidth'(OneSample) : SlopeSumWidth'(0)) +
            slope_round[line];
        slope_log2n_q[line] <= line_log2n[line];
        slope_zero_q[line] <= !line_running[line];
        if (slope_zero_q[line]) begin
          trk_ctl_slope[line] <= '0;
        end else if (slope_log2n_q[line] > Log2nWidth'(PhaseShiftBase)) begin
          trk_ctl_slope[line] <= SlopeWidth'(slope_ahead_q[line] >>>
              (slope_log2n_q[line] - Log2nWidth'(PhaseShiftBase)));
        end else begin
          trk_ctl_slope[line] <= SlopeWidth'(slope_ahead_q[line] <<< (Log2nWidth'(PhaseShiftBase) -
              slope_log2n_q[line]));
        end
      end
    end
  end

endmodule
