// Proof properties of the vectoring buffer, as concurrent assertions

module gmb_vec_buffer_formal_chk
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned USER_WIDTH = VecUsUserWidth,
    parameter  int unsigned HEAD_BOUND = 36,
    localparam int unsigned Slots      = 16,
    localparam int unsigned FillWidth  = $clog2(Slots + 1),
    localparam int unsigned CountWidth = VecToneCountWidth + 1,
    localparam int unsigned WaitWidth  = 8,
    localparam int unsigned OwedWidth  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_tid_valid,
    input logic [VecLineWidth-1:0] s_tid,
    input logic [  USER_WIDTH-1:0] s_tuser,

    input logic                         buf_mat_sym_valid,
    input logic                         mat_buf_sym_ready,
    input logic [     VecLineWidth-1:0] sym_line,
    input logic [   VecUsUserWidth-1:0] sym_user,
    input logic [VecToneCountWidth-1:0] sym_tones,

    input logic in_take,
    input logic in_first,
    input logic in_last,
    input logic drop,
    input logic ctl_buf_flush,
    input logic flush_busy_q,
    input logic [VecFlushDropWidth-1:0] mat_buf_flush_drop,
    input logic flush_drop_pulse,
    input logic head_due,
    input logic head_stored,
    input logic write_head_valid,
    input logic write_pop
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  typedef struct packed {
    logic [VecLineWidth-1:0]      line;
    logic [USER_WIDTH-1:0]        user;
    logic [VecToneCountWidth-1:0] tones;
  } record_t;

  // Symbols in arrival order, not yet handed to the matrix
  record_t [Slots-1:0] record_q;
  logic [FillWidth-1:0] record_fill_q;
  logic [CountWidth-1:0] tones_q;
  logic [CountWidth-1:0] tones_next;
  logic handoff;

  assign handoff = buf_mat_sym_valid && mat_buf_sym_ready;
  assign tones_next = (in_first ? CountWidth'(0) : tones_q) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_fill_q <= '0;
      tones_q       <= '0;
    end else if (drop) begin
      record_fill_q <= '0;
    end else begin
      record_fill_q <= record_fill_q + FillWidth'(in_take && in_first) - FillWidth'(handoff);
      if (in_take) begin
        tones_q <= tones_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    record_t [Slots-1:0] records;
    logic [FillWidth-1:0] fill;
    records = record_q;
    fill    = record_fill_q;
    if (handoff) begin
      for (int unsigned index = 0; index + 1 < Slots; index++) begin
        records[index] = records[index+1];
      end
      fill = fill - 1'b1;
    end
    if (in_take && in_first) begin
      records[fill].line = s_tid;
      records[fill].user = s_tuser;
      fill = fill + 1'b1;
    end
    if (in_last) begin
      records[fill-1'b1].tones = (tones_next > CountWidth'(VecTonesMax)) ?
          VecToneCountWidth'(VecTonesMax) : VecToneCountWidth'(tones_next);
    end
    record_q <= records;
  end

  // Head wait once its symbol and set are decided
  logic [WaitWidth-1:0] head_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (head_due && !flush_busy_q && head_wait_q != '1) begin
      head_wait_q <= head_wait_q + 1'b1;
    end else if (!head_due) begin
      head_wait_q <= '0;
    end
  end

  // Offer once stored, and the write queue behind it
  logic offer_wait_q;
  logic write_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait_q   <= 1'b0;
      write_waited_q <= 1'b0;
    end else begin
      offer_wait_q   <= head_due && head_stored && !flush_busy_q;
      write_waited_q <= write_head_valid && !write_pop && !drop;
    end
  end

  // Order, fields and progress
  a_buffer_handoff_owed :
  assert property (handoff |-> record_fill_q != '0);

  a_buffer_handoff_order :
  assert property (handoff |-> sym_line == record_q[0].line
      && sym_user == VecUsUserWidth'(record_q[0].user) && sym_tones == record_q[0].tones);

  // A flush command withdraws the offer in its own cycle, before the busy flag
  a_buffer_head_offered :
  assert property (offer_wait_q && !ctl_buf_flush && !flush_busy_q
                   |-> buf_mat_sym_valid || !head_due);

  // Flush-drop pulses owed: one per symbol not handed at a drop, plus the
  // matrix's count, paid one per cycle
  logic [OwedWidth-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (drop ? OwedWidth'(record_fill_q) : '0)
          + OwedWidth'(mat_buf_flush_drop) - OwedWidth'(flush_drop_pulse);
    end
  end

  a_buffer_flush_drop_paid :
  assert property (flush_drop_pulse == (owed_q != '0));

  a_buffer_write_wait :
  assert property (write_waited_q && write_head_valid && !drop |-> write_pop);

  a_buffer_head_bound :
  assert property (32'(head_wait_q) <= HEAD_BOUND);

  logic unused_valid;
  assign unused_valid = s_tid_valid;

endmodule

bind gmb_vec_buffer gmb_vec_buffer_formal_chk #(
    .USER_WIDTH(USER_WIDTH)
) u_gmb_vec_buffer_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_tid_valid(s_tvalid),
    .s_tid(s_tid),
    .s_tuser(s_tuser),
    .buf_mat_sym_valid(buf_mat_sym_valid),
    .mat_buf_sym_ready(mat_buf_sym_ready),
    .sym_line(buf_mat_sym.line),
    .sym_user(buf_mat_sym.user),
    .sym_tones(buf_mat_sym.tones),
    .in_take(in_take),
    .in_first(in_first),
    .in_last(in_last),
    .drop(drop),
    .ctl_buf_flush(ctl_buf_flush),
    .flush_busy_q(flush_busy_q),
    .mat_buf_flush_drop(mat_buf_flush_drop),
    .flush_drop_pulse(buf_ctl_events.flush_drop),
    .head_due         (order_valid && slot_decided_q[order_head]
                       && (!slot_member_q[order_head] || !set_open[slot_set_q[order_head]])
                       && !buf_mat_sym_valid),
    .head_stored      (slot_stored_q[order_head]
                       && (!slot_member_q[order_head] || set_stored[slot_set_q[order_head]])),
    .write_head_valid(u_banks.write_head_valid),
    .write_pop(u_banks.write_pop)
);
