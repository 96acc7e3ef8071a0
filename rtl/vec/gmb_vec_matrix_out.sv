// Matrix output stage: FIFO, flush bookkeeping and SAT pulses
//
// Tones leave the output FIFO in stream order. We count the symbols taken but
// not yet shown on m_tvalid (pending) and the symbols a flush dropped whose
// tones have not all left the FIFO (killed). A flush command turns every
// pending symbol into a killed one, and while no shown symbol is at the head
// the tones of killed symbols are popped with m_tvalid low.

module gmb_vec_matrix_out
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned PART_WIDTH = VecUsPartWidth,
    parameter  int unsigned USER_WIDTH = VecUsUserWidth,
    parameter  int unsigned OUT_DEPTH  = 12,
    localparam int unsigned FillWidth  = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Symbols taken, flush commands and the drop count to the buffer
    input  logic                         head_take,
    input  logic                         ctl_mat_flush,
    output logic [VecFlushDropWidth-1:0] out_pending,
    output logic [VecFlushDropWidth-1:0] out_killed,
    output logic [VecFlushDropWidth-1:0] mat_buf_flush_drop,

    // Results of the datapath
    input  logic                    path_out_valid,
    output logic                    path_out_ready,
    input  logic [2*PART_WIDTH-1:0] path_out_data,
    input  logic [VecLineWidth-1:0] path_out_line,
    input  logic [  USER_WIDTH-1:0] path_out_user,
    input  logic                    path_out_last,
    input  logic                    path_out_sat,

    // Output stream
    output logic                    m_tvalid,
    input  logic                    m_tready,
    output logic [2*PART_WIDTH-1:0] m_tdata,
    output logic [VecLineWidth-1:0] m_tid,
    output logic [  USER_WIDTH-1:0] m_tuser,
    output logic                    m_tlast,

    output logic                          out_pop,
    output logic          [FillWidth-1:0] out_fill,
    output gmb_vec_mask_t                 mat_ctl_sat
);

  typedef struct packed {
    logic [2*PART_WIDTH-1:0] data;
    logic [VecLineWidth-1:0] line;
    logic [USER_WIDTH-1:0]   user;
    logic                    last;
    logic                    sat;
  } out_entry_t;

  out_entry_t                            fifo_in;
  out_entry_t                            head;
  logic                                  head_valid;
  logic                                  head_ready;
  logic                                  open_q;
  logic          [VecFlushDropWidth-1:0] pending_q;
  logic          [VecFlushDropWidth-1:0] killed_q;
  logic          [VecFlushDropWidth-1:0] drop_q;
  gmb_vec_mask_t                         sat_q;
  logic                                  hide;
  logic                                  send;
  logic                                  discard;
  logic                                  first_show;

  // Output FIFO
  // Credits in the issue stage keep it from filling, so its input is never
  // refused.
  assign fifo_in = '{
          data: path_out_data,
          line: path_out_line,
          user: path_out_user,
          last: path_out_last,
          sat: path_out_sat
      };

  gmb_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (path_out_valid),
      .in_ready (path_out_ready),
      .in_data  (fifo_in),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .fill     (out_fill)
  );

  // Show or discard the head
  // A head that belongs to no open symbol is hidden while a killed symbol is
  // ahead, counting those killed in this very cycle. The open symbol's head
  // stays shown until it is taken.
  assign hide = !open_q && ((killed_q != '0) || (ctl_mat_flush && (pending_q != '0)));
  assign m_tvalid = head_valid && !hide;
  assign head_ready = m_tready || hide;
  assign out_pop = head_valid && head_ready;
  assign send = m_tvalid && m_tready;
  assign discard = head_valid && hide;

  // With nothing open, a visible head can only be the first tone of a pending
  // symbol.
  assign first_show = m_tvalid && !open_q;

  assign {m_tdata, m_tid, m_tuser, m_tlast} = {head.data, head.line, head.user, head.last};

  // Shown symbol still leaving
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (first_show) begin
      open_q <= !(send && head.last);
    end else if (send && head.last) begin
      open_q <= 1'b0;
    end
  end

  // Pending and killed symbols
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (ctl_mat_flush || head_take || first_show) begin
      pending_q <= (ctl_mat_flush ? '0 : pending_q) + VecFlushDropWidth'(head_take)
          - VecFlushDropWidth'(first_show);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_q <= '0;
    end else if (ctl_mat_flush || (discard && head.last)) begin
      killed_q <= killed_q + (ctl_mat_flush ? pending_q : '0)
          - VecFlushDropWidth'(discard && head.last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else if (ctl_mat_flush || (drop_q != '0)) begin
      drop_q <= ctl_mat_flush ? pending_q : '0;
    end
  end

  assign out_pending        = pending_q;
  assign out_killed         = killed_q;
  assign mat_buf_flush_drop = drop_q;

  // SAT of a tone, counted when it is sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_q <= '0;
    end else begin
      sat_q <= '0;
      if (send && head.sat) begin
        sat_q[head.line] <= 1'b1;
      end
    end
  end

  assign mat_ctl_sat = sat_q;

endmodule
