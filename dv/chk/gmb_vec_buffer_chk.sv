// Checker for gmb_vec_buffer

module gmb_vec_buffer_chk
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned PART_WIDTH = VecUsPartWidth,
    parameter  int unsigned USER_WIDTH = VecUsUserWidth,
    localparam int unsigned Slots      = 16,
    localparam int unsigned SlotWidth  = $clog2(Slots),
    localparam int unsigned FillWidth  = $clog2(Slots + 1),
    localparam int unsigned Sets       = Slots + 4,
    localparam int unsigned SetWidth   = $clog2(Sets),
    localparam int unsigned UsedWidth  = VecAreaAddrWidth + 1,
    localparam int unsigned DropWidth  = $clog2(Slots + (1 << VecFlushDropWidth)) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_tvalid,
    input logic                    s_tready,
    input logic [2*PART_WIDTH-1:0] s_tdata,
    input logic [VecLineWidth-1:0] s_tid,
    input logic [  USER_WIDTH-1:0] s_tuser,
    input logic                    s_tlast,

    input logic                                        buf_mat_sym_valid,
    input logic                                        mat_buf_sym_ready,
    input gmb_vec_sym_t                                buf_mat_sym,
    input logic                                        mat_buf_rd_valid,
    input logic                                        mat_buf_rd_last,
    input logic                [VecFlushDropWidth-1:0] mat_buf_flush_drop,
    input logic                                        mat_buf_out_idle,
    input logic                                        ctl_buf_flush,
    input logic                                        buf_ctl_flush_busy,
    input logic                                        buf_ctl_flush_done,
    input gmb_vec_buf_events_t                         buf_ctl_events,

    // Internal
    input logic                                        in_take,
    input logic                                        in_first,
    input logic                                        in_store,
    input logic                                        in_last,
    input logic                                        in_member,
    input logic                                        in_stall_close,
    input logic [ SetWidth-1:0]                        in_set,
    input logic [ SetWidth-1:0]                        in_set_q,
    input logic                                        in_discard_q,
    input logic                                        queue_full,
    input logic [    Slots-1:0]                        slot_valid_q,
    input logic [    Slots-1:0]                        slot_decided_q,
    input logic [    Slots-1:0]                        slot_member_q,
    input logic [    Slots-1:0]                        slot_stored_q,
    input logic [    Slots-1:0]                        slot_freed_q,
    input logic [    Slots-1:0][VecToneCountWidth-1:0] slot_tones_q,
    input logic [    Slots-1:0][         SetWidth-1:0] slot_set_q,
    input logic [ VecLines-1:0][        UsedWidth-1:0] area_used_q,
    input logic                                        order_valid,
    input logic [SlotWidth-1:0]                        order_head,
    input logic [FillWidth-1:0]                        order_fill,
    input logic                                        head_member,
    input logic                                        sym_valid_q,
    input logic [SlotWidth-1:0]                        sym_slot_q,
    input logic                                        sending_q,
    input logic                                        free_q,
    input logic [SlotWidth-1:0]                        cur_slot_q,
    input logic                                        cur_member_q,
    input logic                                        flush_busy_q,
    input logic                                        drop,
    input logic [DropWidth-1:0]                        flush_drop_pending_q,
    input logic [     Sets-1:0]                        set_open,
    input logic [ SetWidth-1:0]                        head_set
);

  localparam int unsigned HeadBound = 40;
  localparam logic [UsedWidth-1:0] AreaFull = UsedWidth'(VecAreaTones);

  logic handoff;
  logic head_may_leave;

  assign handoff = buf_mat_sym_valid && mat_buf_sym_ready;

  // Decided head whose set no longer waits, storage aside
  assign head_may_leave = order_valid && slot_decided_q[order_head]
      && (!slot_member_q[order_head] || !set_open[head_set]);

  default clocking @(posedge clk);
  endclocking

  // Nothing taken in reset
  a_no_transfer_in_reset :
  assert property (!rst_n |-> !s_tready && !buf_mat_sym_valid);

  default disable iff (!rst_n); a_outputs_known :
  assert property (!$isunknown(
      {s_tready, buf_mat_sym_valid, buf_ctl_flush_busy, buf_ctl_flush_done, buf_ctl_events}
  ));

  // Handshakes held while stalled
  a_input_held :
  assert property (rst_n && s_tvalid && !s_tready |=> s_tvalid && $stable(
      {s_tdata, s_tid, s_tuser, s_tlast}
  ));

  // A flush command withdraws a symbol that was not taken
  a_symbol_held :
  assert property (rst_n && buf_mat_sym_valid && !mat_buf_sym_ready |=> ctl_buf_flush
                   || (buf_mat_sym_valid && $stable(
      buf_mat_sym
  )));

  // Nothing handed from a flush command until its drop
  a_no_offer_in_flush :
  assert property (rst_n && (ctl_buf_flush || buf_ctl_flush_busy) |-> !buf_mat_sym_valid);

  a_symbol_known :
  assert property (buf_mat_sym_valid |-> !$isunknown(buf_mat_sym));

  // Queue and areas never pass their bounds
  a_slot_when_free :
  assert property (in_take && in_first |-> !queue_full);

  a_order_within_slots :
  assert property (order_fill <= FillWidth'($countones(slot_valid_q)));

  for (genvar line = 0; line < VecLines; line++) begin : g_area
    a_area_bound :
    assert property (area_used_q[line] <= AreaFull);
  end

  a_store_has_room :
  assert property (in_take && in_store |-> area_used_q[s_tid] < AreaFull);

  // Set ids name table entries wherever the table is read
  a_set_id_input :
  assert property (in_take |-> in_set < Sets);

  a_set_id_symbol :
  assert property (in_set_q < Sets);

  a_set_id_head :
  assert property (order_valid |-> head_set < Sets);

  a_set_id_handoff :
  assert property (handoff |-> slot_set_q[sym_slot_q] < Sets);

  // Symbols leave in order, decided, stored and once
  a_handoff_head :
  assert property (handoff |-> order_valid && sym_slot_q == order_head);

  a_handoff_slot :
  assert property (handoff |-> slot_valid_q[sym_slot_q] && slot_decided_q[sym_slot_q]
                   && slot_stored_q[sym_slot_q] && !slot_freed_q[sym_slot_q]);

  a_handoff_tones :
  assert property (handoff |-> buf_mat_sym.tones == slot_tones_q[sym_slot_q]
                   && buf_mat_sym.tones != '0 && buf_mat_sym.tones <= VecTonesMax);

  a_handoff_member :
  assert property (handoff |-> buf_mat_sym.in_set == slot_member_q[sym_slot_q]);

  // The matrix takes the next symbol at the last read of the current one at
  // the earliest
  a_one_symbol_at_a_time :
  assert property (handoff |-> !sending_q || (mat_buf_rd_valid && mat_buf_rd_last));

  // Arrival copy: line, TUSER and tone count of every symbol, in order
  logic [VecLineWidth-1:0] copy_line_q [Slots];
  logic [  USER_WIDTH-1:0] copy_user_q [Slots];
  logic [VecToneCountWidth:0] copy_tones_q[Slots];
  logic [   SlotWidth-1:0] copy_head_q;
  logic [   SlotWidth-1:0] copy_tail_q;
  logic [VecToneCountWidth:0] copy_count_q;
  logic [VecToneCountWidth:0] copy_count;

  assign copy_count = (in_first ? '0 : copy_count_q) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_head_q  <= '0;
      copy_tail_q  <= '0;
      copy_count_q <= '0;
    end else if (drop) begin
      copy_head_q  <= '0;
      copy_tail_q  <= '0;
      copy_count_q <= '0;
    end else begin
      if (in_take) begin
        copy_count_q <= copy_count;
      end
      if (in_last) begin
        copy_tail_q <= copy_tail_q + 1'b1;
      end
      if (handoff) begin
        copy_head_q <= copy_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && in_first) begin
      copy_line_q[copy_tail_q] <= s_tid;
      copy_user_q[copy_tail_q] <= s_tuser;
    end
    if (in_last) begin
      copy_tones_q[copy_tail_q] <= copy_count;
    end
  end

  a_handoff_in_order :
  assert property (handoff |-> buf_mat_sym.line == copy_line_q[copy_head_q]
                   && buf_mat_sym.user == VecUsUserWidth'(copy_user_q[copy_head_q]));

  a_handoff_tone_count :
  assert property (handoff |-> buf_mat_sym.tones == ((copy_tones_q[copy_head_q] > VecTonesMax) ?
                   VecToneCountWidth'(VecTonesMax) : VecToneCountWidth'(copy_tones_q[copy_head_q])));

  // Reads only of the current symbol, never of freed storage
  a_read_while_sending :
  assert property (mat_buf_rd_valid |-> sending_q);

  a_read_not_freed :
  assert property (mat_buf_rd_valid |-> slot_valid_q[cur_slot_q] && !slot_freed_q[cur_slot_q]);

  a_member_flag_held :
  assert property (sending_q && !(mat_buf_rd_valid && mat_buf_rd_last) |=> $stable(cur_member_q));

  // Exactly tones reads a symbol, the last one marked. From a flush command
  // until its drop the matrix may end an unshown symbol with an early last read.
  logic [VecToneCountWidth-1:0] reads_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_left_q <= '0;
    end else if (handoff) begin
      reads_left_q <= buf_mat_sym.tones;
    end else if (mat_buf_rd_valid) begin
      reads_left_q <= mat_buf_rd_last ? '0 : reads_left_q - 1'b1;
    end
  end

  a_read_owed :
  assert property (mat_buf_rd_valid |-> reads_left_q != '0);

  a_read_last_at_count :
  assert property (mat_buf_rd_valid && reads_left_q == VecToneCountWidth'(1) |-> mat_buf_rd_last);

  a_read_last_early :
  assert property (mat_buf_rd_valid && mat_buf_rd_last && reads_left_q != VecToneCountWidth'(1)
                   |-> ctl_buf_flush || flush_busy_q);

  // Progress: a head that may leave is offered within the bound
  a_head_progress :
  assert property (head_may_leave && !flush_busy_q |-> ##[0:HeadBound]
                   (buf_mat_sym_valid || flush_busy_q || !order_valid));

  // Flush
  a_flush_busy_until_drop :
  assert property (rst_n && ctl_buf_flush && !drop |=> buf_ctl_flush_busy);

  a_drop_idle :
  assert property (drop |-> !sending_q && !sym_valid_q && !free_q && mat_buf_out_idle
                   && buf_ctl_flush_done);

  a_no_take_in_flush :
  assert property (flush_busy_q && !in_discard_q |-> !s_tready);

  a_flush_progress :
  assert property (flush_busy_q && !sym_valid_q && !sending_q && mat_buf_out_idle
                   |-> ##[0:2] buf_ctl_flush_done);

  // The matrix's drop count comes only in the cycle after a command and counts
  // each symbol taken since the command before at most once. The pending
  // pulses never wrap.
  logic                       command_q;
  logic [VecFlushDropWidth:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= 1'b0;
      taken_q   <= '0;
    end else begin
      command_q <= ctl_buf_flush;
      if (command_q) begin
        taken_q <= '0;
      end else if (handoff && taken_q != '1) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  a_flush_drop_after_command :
  assert property (mat_buf_flush_drop != '0 |-> command_q);

  a_flush_drop_taken :
  assert property (command_q |-> (VecFlushDropWidth + 1)'(mat_buf_flush_drop) <= taken_q);

  a_flush_drop_no_wrap :
  assert property (32'(flush_drop_pending_q) + (drop ? 32'(order_fill) : 0)
                   + 32'(mat_buf_flush_drop) < (1 << DropWidth));

  // One line per event and cycle
  a_late_one_line :
  assert property ($onehot0(buf_ctl_events.late));

  a_size_one_line :
  assert property ($onehot0(buf_ctl_events.size));

  a_member_at_last_tone :
  assert property (in_member |-> in_last);

  // Corner cases reached
  c_stall_close :
  cover property (in_stall_close);

  c_queue_full :
  cover property (queue_full);

  c_drop_with_symbols :
  cover property (drop && order_fill != '0);

  c_discard :
  cover property (in_discard_q && s_tvalid && s_tready);

  c_member_handed :
  cover property (handoff && head_member);

  c_read_last_early :
  cover property (mat_buf_rd_valid && mat_buf_rd_last && reads_left_q != VecToneCountWidth'(1));

  c_flush_drop_from_matrix :
  cover property (mat_buf_flush_drop != '0);

endmodule

bind gmb_vec_buffer gmb_vec_buffer_chk #(
    .PART_WIDTH(PART_WIDTH),
    .USER_WIDTH(USER_WIDTH)
) u_gmb_vec_buffer_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_tvalid            (s_tvalid),
    .s_tready            (s_tready),
    .s_tdata             (s_tdata),
    .s_tid               (s_tid),
    .s_tuser             (s_tuser),
    .s_tlast             (s_tlast),
    .buf_mat_sym_valid   (buf_mat_sym_valid),
    .mat_buf_sym_ready   (mat_buf_sym_ready),
    .buf_mat_sym         (buf_mat_sym),
    .mat_buf_rd_valid    (mat_buf_rd_valid),
    .mat_buf_rd_last     (mat_buf_rd_last),
    .mat_buf_flush_drop  (mat_buf_flush_drop),
    .mat_buf_out_idle    (mat_buf_out_idle),
    .ctl_buf_flush       (ctl_buf_flush),
    .buf_ctl_flush_busy  (buf_ctl_flush_busy),
    .buf_ctl_flush_done  (buf_ctl_flush_done),
    .buf_ctl_events      (buf_ctl_events),
    .in_take             (in_take),
    .in_first            (in_first),
    .in_store            (in_store),
    .in_last             (in_last),
    .in_member           (in_member),
    .in_stall_close      (in_stall_close),
    .in_set              (in_set),
    .in_set_q            (in_set_q),
    .in_discard_q        (in_discard_q),
    .queue_full          (queue_full),
    .slot_valid_q        (slot_valid_q),
    .slot_decided_q      (slot_decided_q),
    .slot_member_q       (slot_member_q),
    .slot_stored_q       (slot_stored_q),
    .slot_freed_q        (slot_freed_q),
    .slot_tones_q        (slot_tones_q),
    .slot_set_q          (slot_set_q),
    .area_used_q         (area_used_q),
    .order_valid         (order_valid),
    .order_head          (order_head),
    .order_fill          (order_fill),
    .head_member         (head_member),
    .sym_valid_q         (sym_valid_q),
    .sym_slot_q          (sym_slot_q),
    .sending_q           (sending_q),
    .free_q              (free_q),
    .cur_slot_q          (cur_slot_q),
    .cur_member_q        (cur_member_q),
    .flush_busy_q        (flush_busy_q),
    .drop                (drop),
    .flush_drop_pending_q(flush_drop_pending_q),
    .set_open            (set_open[Sets-1:0]),
    .head_set            (head_set)
);
