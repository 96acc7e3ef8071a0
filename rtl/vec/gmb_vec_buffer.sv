// Vectoring buffer of one direction
//
// Symbols are classified at their first tone on s_*: a possible member of an
// open set, the opener of a new set, a late symbol, or one that passes
// unchanged. Every symbol takes one of 16 slots and its tones a run of its
// line's ring area, and membership is decided at its last tone. The head of
// the arrival order goes to the matrix once its tones are stored and, for a
// member, once its set has closed. Storage is freed after the matrix's last
// read, and for members only after the last member of the set has been read.

module gmb_vec_buffer
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PART_WIDTH = VecUsPartWidth,
    parameter int unsigned USER_WIDTH = VecUsUserWidth,
    parameter bit          HAS_REF    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Input stream
    input  logic                    s_tvalid,
    output logic                    s_tready,
    input  logic [2*PART_WIDTH-1:0] s_tdata,
    input  logic [VecLineWidth-1:0] s_tid,
    input  logic [  USER_WIDTH-1:0] s_tuser,
    input  logic                    s_tlast,

    // Configuration and commands
    input  gmb_vec_cfg_t  ctl_buf_cfg,
    input  gmb_vec_live_t ctl_buf_live,
    input  logic          ctl_buf_flush,
    output logic          buf_ctl_flush_busy,
    output logic          buf_ctl_flush_done,

    // Head symbol to the matrix
    output logic         buf_mat_sym_valid,
    input  logic         mat_buf_sym_ready,
    output gmb_vec_sym_t buf_mat_sym,

    // Tone reads of the head's set, data VecBufferReadLatency cycles later
    input  logic                                      mat_buf_rd_valid,
    input  logic [VecToneWidth-1:0]                   mat_buf_rd_tone,
    input  logic                                      mat_buf_rd_last,
    output logic [    VecLines-1:0][2*PART_WIDTH-1:0] buf_mat_rd_data,

    // Symbols taken by the matrix and dropped by a flush, and its empty pipeline
    input logic [VecFlushDropWidth-1:0] mat_buf_flush_drop,
    input logic                         mat_buf_out_idle,

    output gmb_vec_buf_events_t buf_ctl_events
);

  localparam int unsigned Slots = 16;
  localparam int unsigned SlotWidth = $clog2(Slots);
  // Room for a set per stored symbol and four open sets besides, so only the
  // open-set limit can stall a new set
  localparam int unsigned Sets = Slots + 4;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned SetIds = 1 << SetWidth;
  localparam int unsigned CountWidth = VecToneCountWidth + 1;
  localparam int unsigned UsedWidth = VecAreaAddrWidth + 1;
  localparam int unsigned FillWidth = $clog2(Slots + 1);
  localparam int unsigned DropWidth = $clog2(Slots + (1 << VecFlushDropWidth)) + 1;
  localparam int unsigned PendingWidth = $clog2(VecLines + 1);
  localparam logic [CountWidth-1:0] StoredMax = CountWidth'(VecTonesMax);
  localparam logic [UsedWidth-1:0] AreaFull = UsedWidth'(VecAreaTones);

  // Symbol classes at the first tone
  typedef enum logic [1:0] {
    CLASS_PLAIN,
    CLASS_MEMBER,
    CLASS_OPEN,
    CLASS_LATE
  } class_e;

  // Flush
  logic flush_busy_q;
  logic drop;
  logic [DropWidth-1:0] flush_drop_pending_q;

  // Input symbol
  logic in_symbol_q;
  logic in_discard_q;
  logic [SlotWidth-1:0] in_slot_q;
  logic in_cand_q;
  logic [SetWidth-1:0] in_set_q;
  logic in_late_q;
  logic [CountWidth-1:0] in_count_q;

  logic [VecSeqWidth-1:0] in_index;
  logic in_reference;
  class_e in_class;
  logic in_first;
  logic in_cand;
  logic [SetWidth-1:0] in_set;
  logic in_late;
  logic [SlotWidth-1:0] in_slot;
  logic [CountWidth-1:0] in_count;
  logic [CountWidth-1:0] in_tones;
  logic [CountWidth-1:0] in_size;
  logic in_store;
  logic in_stall;
  logic in_accept;
  logic in_take;
  logic in_last;
  logic in_set_is_open;
  logic in_member;
  logic in_cut;
  logic in_late_event;
  logic in_size_event;
  logic in_stall_close;
  logic in_stale_close;
  gmb_vec_mask_t late_event_q;
  gmb_vec_mask_t size_event_q;

  // Slots
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_decided_q;
  logic [Slots-1:0] slot_member_q;
  logic [Slots-1:0] slot_stored_q;
  logic [Slots-1:0] slot_freed_q;
  logic [Slots-1:0][VecLineWidth-1:0] slot_line_q;
  logic [Slots-1:0][USER_WIDTH-1:0] slot_user_q;
  logic [Slots-1:0][VecToneCountWidth-1:0] slot_tones_q;
  logic [Slots-1:0][VecAreaAddrWidth-1:0] slot_base_q;
  logic [Slots-1:0][VecSeqWidth-1:0] slot_index_q;
  logic [Slots-1:0][SetWidth-1:0] slot_set_q;
  logic [SlotWidth-1:0] slot_free_id;
  logic queue_full;
  logic [Slots-1:0] slot_releasing;

  // Arrival order
  logic order_valid;
  logic [SlotWidth-1:0] order_head;
  logic [FillWidth-1:0] order_fill;
  logic order_ready;

  // Line areas
  logic [VecLines-1:0][VecAreaAddrWidth-1:0] area_wptr_q;
  logic [VecLines-1:0][UsedWidth-1:0] area_used_q;
  logic [VecLines-1:0] area_full;
  logic [VecLines-1:0] release_valid;
  logic [VecLines-1:0] release_ready;
  logic [VecLines-1:0] release_pop;
  logic [VecLines-1:0][SlotWidth-1:0] release_head;
  logic [VecLines-1:0][FillWidth-1:0] release_fill;

  // Write queue
  logic write_valid;
  logic write_ready;
  logic stored_valid;
  logic [SlotWidth-1:0] stored_slot;

  // Sets
  logic set_hit;
  logic [SetWidth-1:0] set_hit_id;
  logic set_hit_vectored;
  logic set_hit_taken;
  logic set_newer;
  logic set_full;
  logic [SetWidth-1:0] set_free_id;
  logic [Sets-1:0] set_valid;
  logic [SetIds-1:0] set_open;
  logic [Sets-1:0][VecSeqWidth-1:0] set_index;
  gmb_vec_cfg_t [SetIds-1:0] set_cfg;
  gmb_vec_mask_t [SetIds-1:0] set_present;
  logic [SetIds-1:0][VecLines-1:0][VecAreaAddrWidth-1:0] set_base;
  logic [SetIds-1:0][PendingWidth-1:0] set_pending;
  logic [SetIds-1:0] set_first_done;
  logic [SetIds-1:0] set_open_q;
  gmb_vec_cfg_t [SetIds-1:0] set_cfg_q;
  logic [SetIds-1:0] set_stored;
  gmb_vec_mask_t set_missing;

  // Head and current symbol
  logic head_member;
  logic [SetWidth-1:0] head_set;
  logic head_holds_set;
  logic head_ready;
  gmb_vec_sym_t head_sym;
  logic sym_valid_q;
  gmb_vec_sym_t sym_q;
  logic [SlotWidth-1:0] sym_slot_q;
  logic handoff;
  logic sending_q;
  logic free_q;
  logic free_member_q;
  logic free_last_q;
  logic [SlotWidth-1:0] free_slot_q;
  logic [SetWidth-1:0] free_set_q;
  logic cur_member_q;
  logic cur_last_q;
  logic [SlotWidth-1:0] cur_slot_q;
  logic [SetWidth-1:0] cur_set_q;
  gmb_vec_mask_t cur_lanes_q;
  logic [VecLines-1:0][VecAreaAddrWidth-1:0] cur_base_q;
  logic read_end;
  logic status_unused;

  // First tone classification
  assign in_index = s_tuser[VecSeqWidth-1:0] - ctl_buf_live.set_offset[s_tid];

  if (HAS_REF) begin : g_reference
    assign in_reference = s_tuser[VecUsRefBit];
  end else begin : g_no_reference
    assign in_reference = 1'b0;
  end

  // The half-range compare with the last closed index comes first, so a
  // symbol of a set that is still open but older than a closed one is late.
  always_comb begin
    in_class = CLASS_PLAIN;
    if (!in_reference && (set_hit ? set_hit_vectored : ctl_buf_cfg.vec_mask[s_tid])) begin
      if (!set_newer) begin
        in_class = CLASS_LATE;
      end else if (set_hit) begin
        in_class = set_hit_taken ? CLASS_LATE : CLASS_MEMBER;
      end else begin
        in_class = CLASS_OPEN;
      end
    end
  end

  // This tone's symbol
  assign in_first = !in_symbol_q;
  assign in_cand = in_first ? (in_class == CLASS_MEMBER || in_class == CLASS_OPEN) : in_cand_q;
  assign in_late = in_first ? (in_class == CLASS_LATE) : in_late_q;
  assign in_set = !in_first ? in_set_q : (in_class == CLASS_OPEN) ? set_free_id : set_hit_id;
  assign in_slot = in_first ? slot_free_id : in_slot_q;
  assign in_count = in_first ? '0 : in_count_q;
  assign in_store = (in_count < StoredMax);

  // Storage stall
  assign in_stall = (in_store && area_full[s_tid])
      || (in_first && (queue_full || (in_class == CLASS_OPEN && set_full)));

  assign s_tready = rst_n && (in_discard_q || (!flush_busy_q && write_ready && !in_stall));
  assign in_accept = s_tvalid && s_tready;
  assign in_take = in_accept && !in_discard_q;
  assign in_last = in_take && s_tlast;

  // Stall closure of the head's set
  // The head is the oldest member not handed to the matrix, and it counts only
  // while the matrix reads nothing. A symbol handed or still being read may
  // not have begun at the output yet, and until it has, it stays the head
  // that the output sees.
  assign head_holds_set = order_valid && slot_member_q[order_head] && !sending_q;
  assign in_stall_close = s_tvalid && !flush_busy_q && !in_discard_q && in_stall
      && head_holds_set && set_open_q[slot_set_q[order_head]];

  // A full set table with no set at the head closes the oldest open set when
  // it has no member, because sets opened by symbols of the wrong size would
  // otherwise hold the table for good with the time-out off.
  assign in_stale_close = s_tvalid && !flush_busy_q && !in_discard_q && in_first
      && in_class == CLASS_OPEN && set_full && !sending_q
      && !(head_holds_set && set_open_q[slot_set_q[order_head]]);

  // Last tone decision
  assign in_tones = in_count + 1'b1;
  assign in_size = CountWidth'(1) << (set_cfg[in_set].log2n - 1'b1);
  assign in_set_is_open = set_open[in_set];
  assign in_cut = (in_tones > StoredMax);
  // Members never end at their first tone, so the join works from flops
  assign in_member = in_last && !in_first && in_cand_q && set_open_q[in_set_q]
      && (in_count_q + 1'b1 == CountWidth'(1) << (set_cfg_q[in_set_q].log2n - 1'b1));
  assign in_late_event = in_last && (in_late || (in_cand && !in_set_is_open));
  assign in_size_event = in_last && (in_cut || (in_cand && in_set_is_open && (in_tones != in_size)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol_q <= 1'b0;
      in_discard_q <= 1'b0;
      in_slot_q <= '0;
      in_cand_q <= 1'b0;
      in_set_q <= '0;
      in_late_q <= 1'b0;
      in_count_q <= '0;
    end else if (drop) begin
      // A second drop can meet the TLAST of the symbol still discarded from
      // the first, and that beat must end the discard.
      in_symbol_q  <= 1'b0;
      in_discard_q <= (in_discard_q && !(in_accept && s_tlast)) || in_symbol_q;
    end else if (in_accept && in_discard_q) begin
      in_discard_q <= !s_tlast;
    end else if (in_take) begin
      in_symbol_q <= !s_tlast;
      in_slot_q <= in_slot;
      in_cand_q <= in_cand;
      in_set_q <= in_set;
      in_late_q <= in_late;
      if (in_tones != '1) begin
        in_count_q <= in_tones;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_event_q <= '0;
      size_event_q <= '0;
    end else begin
      late_event_q <= in_late_event ? gmb_vec_mask_t'(1 << s_tid) : '0;
      size_event_q <= in_size_event ? gmb_vec_mask_t'(1 << s_tid) : '0;
    end
  end

  // Slot allocation and state
  always_comb begin
    slot_free_id = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        slot_free_id = SlotWidth'(slot);
      end
    end
  end

  assign queue_full = &slot_valid_q;

  always_comb begin
    slot_releasing = '0;
    for (int unsigned line = 0; line < VecLines; line++) begin
      if (release_pop[line]) begin
        slot_releasing[release_head[line]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_decided_q <= '0;
      slot_member_q  <= '0;
      slot_stored_q  <= '0;
      slot_freed_q   <= '0;
    end else if (drop) begin
      slot_valid_q   <= '0;
      slot_decided_q <= '0;
      slot_member_q  <= '0;
      slot_stored_q  <= '0;
      slot_freed_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (in_take && in_first && in_slot == SlotWidth'(slot)) begin
          slot_valid_q[slot]   <= 1'b1;
          slot_decided_q[slot] <= 1'b0;
          slot_member_q[slot]  <= 1'b0;
          slot_stored_q[slot]  <= 1'b0;
          slot_freed_q[slot]   <= 1'b0;
        end else if (slot_releasing[slot]) begin
          slot_valid_q[slot] <= 1'b0;
        end
        if (in_last && in_slot == SlotWidth'(slot)) begin
          slot_decided_q[slot] <= 1'b1;
          slot_member_q[slot]  <= in_member;
        end
        if (stored_valid && stored_slot == SlotWidth'(slot)) begin
          slot_stored_q[slot] <= 1'b1;
        end
        if (free_q && slot_valid_q[slot]) begin
          if (!free_member_q && free_slot_q == SlotWidth'(slot)) begin
            slot_freed_q[slot] <= 1'b1;
          end
          if (free_member_q && free_last_q && slot_member_q[slot] && slot_set_q[slot] == free_set_q)
          begin
            slot_freed_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && in_first) begin
      slot_line_q[in_slot]  <= s_tid;
      slot_user_q[in_slot]  <= s_tuser;
      slot_base_q[in_slot]  <= area_wptr_q[s_tid];
      slot_index_q[in_slot] <= in_index;
      slot_set_q[in_slot]   <= in_set;
    end
    if (in_last) begin
      slot_tones_q[in_slot] <= in_cut ? VecToneCountWidth'(VecTonesMax) :
          VecToneCountWidth'(in_tones);
    end
  end

  // Arrival order of the slots
  gmb_fifo #(
      .WIDTH(SlotWidth),
      .DEPTH(Slots)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (in_take && in_first),
      .in_ready (order_ready),
      .in_data  (in_slot),
      .out_valid(order_valid),
      .out_ready(handoff),
      .out_data (order_head),
      .fill     (order_fill)
  );

  // Line areas, given back oldest first
  for (genvar line = 0; line < VecLines; line++) begin : g_area
    gmb_fifo #(
        .WIDTH(SlotWidth),
        .DEPTH(Slots)
    ) u_release_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (drop),
        .in_valid (in_take && in_first && s_tid == VecLineWidth'(line)),
        .in_ready (release_ready[line]),
        .in_data  (in_slot),
        .out_valid(release_valid[line]),
        .out_ready(release_pop[line]),
        .out_data (release_head[line]),
        .fill     (release_fill[line])
    );

    assign release_pop[line] = release_valid[line] && slot_freed_q[release_head[line]] && !drop;
    assign area_full[line]   = (area_used_q[line] == AreaFull);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        area_wptr_q[line] <= '0;
        area_used_q[line] <= '0;
      end else if (drop) begin
        area_wptr_q[line] <= '0;
        area_used_q[line] <= '0;
      end else begin
        if (in_take && in_store && s_tid == VecLineWidth'(line)) begin
          area_wptr_q[line] <= area_wptr_q[line] + 1'b1;
        end
        area_used_q[line] <= area_used_q[line]
            + UsedWidth'(in_take && in_store && s_tid == VecLineWidth'(line))
            - (release_pop[line] ? UsedWidth'(slot_tones_q[release_head[line]]) : '0);
      end
    end
  end

  // Banks
  assign write_valid = in_take && (in_store || s_tlast);

  gmb_vec_buffer_banks #(
      .PART_WIDTH(PART_WIDTH),
      .SLOTS     (Slots)
  ) u_banks (
      .clk                (clk),
      .rst_n              (rst_n),
      .drop               (drop),
      .in_buf_wr_valid    (write_valid),
      .buf_in_wr_ready    (write_ready),
      .in_buf_wr_line     (s_tid),
      .in_buf_wr_addr     (area_wptr_q[s_tid]),
      .in_buf_wr_data     (s_tdata),
      .in_buf_wr_store    (in_store),
      .in_buf_wr_done     (s_tlast),
      .in_buf_wr_slot     (in_slot),
      .buf_in_stored_valid(stored_valid),
      .buf_in_stored_slot (stored_slot),
      .mat_buf_rd_valid   (mat_buf_rd_valid),
      .mat_buf_rd_tone    (mat_buf_rd_tone),
      .cur_buf_rd_lanes   (cur_lanes_q),
      .cur_buf_rd_base    (cur_base_q),
      .buf_mat_rd_data    (buf_mat_rd_data)
  );

  // Sets
  gmb_vec_buffer_sets #(
      .SETS(Sets)
  ) u_sets (
      .clk                (clk),
      .rst_n              (rst_n),
      .drop               (drop),
      .ctl_buf_cfg        (ctl_buf_cfg),
      .ctl_buf_timeout    (ctl_buf_live.set_timeout),
      .in_set_index       (in_index),
      .in_set_line        (s_tid),
      .set_in_hit         (set_hit),
      .set_in_hit_id      (set_hit_id),
      .set_in_hit_vectored(set_hit_vectored),
      .set_in_hit_taken   (set_hit_taken),
      .set_in_newer       (set_newer),
      .set_in_full        (set_full),
      .set_in_free_id     (set_free_id),
      .in_set_open        (in_take && in_first && in_class == CLASS_OPEN),
      .in_set_join        (in_member),
      .in_set_join_id     (in_set_q),
      .in_set_join_line   (slot_line_q[in_slot_q]),
      .in_set_join_base   (slot_base_q[in_slot_q]),
      .in_set_hold        (in_symbol_q && in_cand_q),
      .in_set_hold_id     (in_set_q),
      .in_set_stall_close (in_stall_close),
      .in_set_stall_id    (slot_set_q[order_head]),
      .in_set_stale_close (in_stale_close),
      .out_set_handoff    (handoff && sym_q.in_set),
      .out_set_handoff_id (slot_set_q[sym_slot_q]),
      .out_set_release    (free_q && free_member_q && free_last_q),
      .out_set_release_id (free_set_q),
      .set_valid          (set_valid),
      .set_open           (set_open[Sets-1:0]),
      .set_index          (set_index),
      .set_cfg            (set_cfg[Sets-1:0]),
      .set_present        (set_present[Sets-1:0]),
      .set_base           (set_base[Sets-1:0]),
      .set_pending        (set_pending[Sets-1:0]),
      .set_first_done     (set_first_done[Sets-1:0]),
      .set_open_q         (set_open_q[Sets-1:0]),
      .set_cfg_q          (set_cfg_q[Sets-1:0]),
      .set_ctl_missing    (set_missing)
  );

  // Set ids past the table
  // A set id can name 32 entries and the table holds 20. The ids above it are
  // never given to a symbol, but slot fields that were never written and the
  // head of an empty order can still hold one. They read as a closed set with
  // no member, nothing stored and no configuration, so every read of the
  // table is defined and no compare is added to its paths.
  assign set_open[SetIds-1:Sets] = '0;
  assign set_open_q[SetIds-1:Sets] = '0;
  assign set_cfg[SetIds-1:Sets] = '0;
  assign set_cfg_q[SetIds-1:Sets] = '0;
  assign set_present[SetIds-1:Sets] = '0;
  assign set_base[SetIds-1:Sets] = '0;
  assign set_pending[SetIds-1:Sets] = '0;
  assign set_first_done[SetIds-1:Sets] = '0;

  // Every member of a set in its bank
  always_comb begin
    set_stored = '0;
    for (int unsigned entry = 0; entry < Sets; entry++) begin
      set_stored[entry] = 1'b1;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_valid_q[slot] && slot_member_q[slot] && slot_set_q[slot] == SetWidth'(entry)
            && !slot_stored_q[slot]) begin
          set_stored[entry] = 1'b0;
        end
      end
    end
  end

  // Head symbol
  assign head_member = slot_member_q[order_head];
  assign head_set = slot_set_q[order_head];
  assign head_ready = order_valid && !flush_busy_q && !sym_valid_q
      && slot_decided_q[order_head] && slot_stored_q[order_head]
      && (!head_member || (!set_open[head_set] && set_stored[head_set]));

  always_comb begin
    head_sym = '0;
    head_sym.line = slot_line_q[order_head];
    head_sym.user = VecUsUserWidth'(slot_user_q[order_head]);
    head_sym.tones = slot_tones_q[order_head];
    head_sym.in_set = head_member;
    head_sym.set_index = slot_index_q[order_head];
    if (head_member) begin
      head_sym.present = set_present[head_set];
      head_sym.complete = (set_present[head_set] == set_cfg[head_set].vec_mask);
      head_sym.set_first = !set_first_done[head_set];
      head_sym.set_last = (set_pending[head_set] == PendingWidth'(1));
      head_sym.cfg = set_cfg[head_set];
    end
  end

  assign handoff = buf_mat_sym_valid && mat_buf_sym_ready;

  // A flush command withdraws a head that the matrix has not taken, because
  // only the symbol already taken is sent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_valid_q <= 1'b0;
    end else if (handoff || ctl_buf_flush) begin
      sym_valid_q <= 1'b0;
    end else if (head_ready) begin
      sym_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_ready) begin
      sym_q <= head_sym;
      sym_slot_q <= order_head;
    end
  end

  // The offer falls in the cycle of a flush command itself, because the
  // matrix may be at its last read and would otherwise take a stored symbol
  // that the flush must drop.
  assign buf_mat_sym_valid = sym_valid_q && !ctl_buf_flush;
  assign buf_mat_sym = sym_q;

  // Current symbol of the matrix reads
  // The next head is offered while the current one is still read, so the
  // matrix can prepare it. The matrix takes it at its last read request at
  // the earliest, and the free of the current symbol works from copies taken
  // at that request.
  assign read_end = sending_q && mat_buf_rd_valid && mat_buf_rd_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_member_q <= 1'b0;
      free_last_q <= 1'b0;
      free_slot_q <= '0;
      free_set_q <= '0;
    end else if (read_end) begin
      free_member_q <= cur_member_q;
      free_last_q <= cur_last_q;
      free_slot_q <= cur_slot_q;
      free_set_q <= cur_set_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
      free_q <= 1'b0;
      cur_member_q <= 1'b0;
      cur_last_q <= 1'b0;
      cur_slot_q <= '0;
      cur_set_q <= '0;
      cur_lanes_q <= '0;
    end else begin
      free_q <= read_end;
      if (handoff) begin
        sending_q <= 1'b1;
        cur_member_q <= sym_q.in_set;
        cur_last_q <= sym_q.set_last;
        cur_slot_q <= sym_slot_q;
        cur_set_q <= slot_set_q[sym_slot_q];
        cur_lanes_q <= sym_q.in_set ? sym_q.present : gmb_vec_mask_t'(1 << sym_q.line);
      end else if (read_end) begin
        sending_q   <= 1'b0;
        cur_lanes_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        cur_base_q[line] <= sym_q.in_set ? set_base[slot_set_q[sym_slot_q]][line] :
            slot_base_q[sym_slot_q];
      end
    end
  end

  // Flush waits until the symbol being sent has left the matrix's output, then
  // drops everything at once
  assign drop = flush_busy_q && !sym_valid_q && !sending_q && !free_q && mat_buf_out_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q <= 1'b0;
    end else if (drop) begin
      flush_busy_q <= 1'b0;
    end else if (ctl_buf_flush) begin
      flush_busy_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_drop_pending_q <= '0;
    end else begin
      flush_drop_pending_q <= flush_drop_pending_q
          + (drop ? DropWidth'(order_fill) : '0)
          + DropWidth'(mat_buf_flush_drop)
          - DropWidth'(flush_drop_pending_q != '0);
    end
  end

  assign buf_ctl_flush_busy = flush_busy_q;
  assign buf_ctl_flush_done = drop;

  // The set index and the live fields other than the offsets and the
  // time-out are for the matrix and the update unit.
  assign status_unused = ^{order_ready, release_ready, release_fill, set_valid, set_index,
                           ctl_buf_live.sync_period, ctl_buf_live.pilot_log2,
                           ctl_buf_live.sync_scale, ctl_buf_live.err_age};

  // Events
  assign buf_ctl_events = '{
          missing: set_missing,
          late: late_event_q,
          size: size_event_q,
          flush_drop: (flush_drop_pending_q != '0)
      };

endmodule
