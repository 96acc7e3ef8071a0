// Slip and stuff requests of the pilot loop, per line
//
// An update that asks for a slip or stuff sends a one-cycle pulse and holds the
// request pending until the period start where it should apply shows it, or
// one period after that if control dropped it. A refused stuff holds off
// further stuffs until an update finds the timing back within the limit.

module gmb_trk_request
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter  int unsigned NUM_LINES      = 1,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                      start_valid,
    input logic [LineIndexWidth-1:0] start_line,
    input logic [      SeqWidth-1:0] start_seq,
    input logic                      start_clear,
    input logic                      start_refused,

    input logic                      write_valid,
    input logic [LineIndexWidth-1:0] write_line,
    input logic [      SeqWidth-1:0] write_seq,
    input logic                      write_slip,
    input logic                      write_stuff,
    input logic                      write_release,
    input logic [     NUM_LINES-1:0] restart,

    output logic [NUM_LINES-1:0] slip_pending_q,
    output logic [NUM_LINES-1:0] stuff_pending_q,
    output logic [NUM_LINES-1:0] stuff_held_q,
    output logic [NUM_LINES-1:0] trk_ctl_slip,
    output logic [NUM_LINES-1:0] trk_ctl_stuff
);

  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);

  // A request from the update of symbol q applies at the period start of q + 2
  localparam logic [SeqWidth-1:0] RequestApplyDistance = 2;

  logic [SeqWidth-1:0] request_seq_q   [NUM_LINES];
  logic                request_over;
  logic                request_refused;

  // Only the period start where the request should apply can show it. One
  // that control dropped shows nothing there, so we give up on it at the next
  // period start, or the loop would wait for it until a restart.
  assign request_over = ((start_seq == request_seq_q[start_line&LineMask]) && start_clear) ||
      (start_seq == request_seq_q[start_line&LineMask] + SeqWidth'(1));
  assign request_refused = (start_seq == request_seq_q[start_line&LineMask]) && start_refused &&
      stuff_pending_q[start_line&LineMask];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        request_seq_q[line] <= '0;
      end
      slip_pending_q  <= '0;
      stuff_pending_q <= '0;
      stuff_held_q    <= '0;
      trk_ctl_slip    <= '0;
      trk_ctl_stuff   <= '0;
    end else begin
      trk_ctl_slip  <= '0;
      trk_ctl_stuff <= '0;

      // The hold is released before a refusal in the same cycle can set it
      if (write_valid && write_release) begin
        stuff_held_q[write_line&LineMask] <= 1'b0;
      end

      // Period starts
      if (start_valid) begin
        if (request_refused) begin
          stuff_held_q[start_line&LineMask] <= 1'b1;
        end
        if (request_over) begin
          slip_pending_q[start_line&LineMask]  <= 1'b0;
          stuff_pending_q[start_line&LineMask] <= 1'b0;
        end
      end

      // New request
      if (write_valid) begin
        if (write_slip || write_stuff) begin
          request_seq_q[write_line&LineMask] <= write_seq + RequestApplyDistance;
        end
        if (write_slip) begin
          slip_pending_q[write_line&LineMask] <= 1'b1;
          trk_ctl_slip[write_line&LineMask]   <= 1'b1;
        end
        if (write_stuff) begin
          stuff_pending_q[write_line&LineMask] <= 1'b1;
          trk_ctl_stuff[write_line&LineMask]   <= 1'b1;
        end
      end

      // Restarts forget everything
      for (int line = 0; line < NUM_LINES; line++) begin
        if (restart[line]) begin
          slip_pending_q[line]  <= 1'b0;
          stuff_pending_q[line] <= 1'b0;
          stuff_held_q[line]    <= 1'b0;
        end
      end
    end
  end

endmodule
