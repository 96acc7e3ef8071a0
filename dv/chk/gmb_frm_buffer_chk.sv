// Checker for gmb_frm_buffer

module gmb_frm_buffer_chk
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter  int unsigned NUM_LINES    = 1,
    parameter  int unsigned LOG2N_MAX    = 14,
    localparam int unsigned BufAddrWidth = $clog2(NUM_LINES << LOG2N_MAX),
    localparam int unsigned QueueFillWidth = $clog2(CommittedMax * NUM_LINES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                            teq_buf_valid,
    input gmb_teq_beat_t                   teq_buf_beat,
    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    input logic                              m_fft_tvalid,
    input logic                              m_fft_tready,
    input logic [         2*TeqOutWidth-1:0] m_fft_tdata,
    input logic [             LineWidth-1:0] m_fft_tid,
    input logic [SymTagWidth+Log2nWidth-1:0] m_fft_tuser,
    input logic                              m_fft_tlast,

    input logic      buf_feq_desc_valid,
    input gmb_desc_t buf_feq_desc,
    input logic      feq_buf_desc_ready,

    input logic                           ctl_ref_tbl_valid,
    input logic                           ref_ctl_tbl_ack,
    input gmb_frm_event_t [NUM_LINES-1:0] buf_ctl_event,

    // Internal
    input logic                                     rd_que_pop,
    input logic                                     rd_que_start,
    input gmb_desc_t                                que_rd_head,
    input logic                                     wr_que_commit_valid,
    input gmb_desc_t                                wr_que_commit_desc,
    input logic             [   NUM_LINES-1:0]      wr_que_open,
    input logic                                     wr_ram_write_s2,
    input logic             [BufAddrWidth-1:0]      wr_ram_addr_s2,
    input gmb_buf_release_t                         rd_buf_skipped,
    input logic                                     queue_push,
    input gmb_desc_t                                queue_push_desc,
    input logic                                     queue_push_ready,
    input logic                                     prefetch_push,
    input logic                                     prefetch_push_ready,
    input logic                                     spill_valid,
    input logic             [   NUM_LINES-1:0][1:0] drop_owed,

    input logic [QueueFillWidth-1:0]                     queue_fill,
    input logic [     NUM_LINES-1:0][CommittedWidth-1:0] queue_count,
    input logic [     NUM_LINES-1:0]                     queue_ref_push,
    input logic                                          queue_head_valid,

    // Write side, at its line stage
    input logic                                             stage_valid,
    input logic             [   LineWidth-1:0]              stage_line,
    input logic                                             stage_first,
    input logic                                             stage_last,
    input logic             [  Log2nWidth-1:0]              stage_log2n,
    input logic             [ TeqOutWidth-1:0]              stage_value,
    input logic                                             wr_ram_write_s1,
    input logic             [BufAddrWidth-1:0]              wr_ram_addr_s1,
    input logic             [BufWordWidth-1:0]              wr_ram_data_s1,
    input logic             [   NUM_LINES-1:0]              que_wr_full,
    input gmb_buf_release_t                                 rd_buf_sent,
    input logic             [   NUM_LINES-1:0]              wr_ctl_drop,
    input logic             [   NUM_LINES-1:0][LOG2N_MAX:0] free_words
);

  localparam int unsigned PtrWidth = LOG2N_MAX;
  localparam int unsigned WordsWidth = LOG2N_MAX + 1;
  localparam int unsigned DescSlots = 4;
  // A line's symbols in the region: those waiting plus two being sent
  localparam int unsigned SlotCount = CommittedMax + 2;
  localparam int unsigned DescSlotWidth = $clog2(DescSlots);
  localparam int unsigned CountWidth = 4;
  localparam int unsigned AckCounterWidth = $clog2(TableAckCyclesMax + 2);

  function automatic logic [WordsWidth-1:0] symbol_words(input logic [Log2nWidth-1:0] log2n);
    return WordsWidth'(1) << (log2n - Log2nWidth'(1));
  endfunction

  // Write-side model
  // A first kept sample opens its symbol if the region has room for it and
  // the queue has room. Its words then go to consecutive addresses from
  // where the line's last committed symbol ended, it commits at its last
  // sample, and every refused or abandoned symbol owes one drop pulse.
  typedef struct packed {
    logic                   open;
    logic [PosWidth-1:0]    count;
    logic [PtrWidth-1:0]    base;
    logic [PtrWidth-1:0]    commit_end;
    logic [WordsWidth-1:0]  committed;
    logic [TeqOutWidth-1:0] even;
    logic [2:0]             drops;
  } write_model_t;

  write_model_t [   NUM_LINES-1:0]      write_model_q;
  write_model_t [   NUM_LINES-1:0]      write_model_next;
  logic         [   NUM_LINES-1:0][2:0] drop_pulses_q;
  logic                                 expect_write;
  logic         [BufAddrWidth-1:0]      expect_addr;
  logic         [BufWordWidth-1:0]      expect_data;
  logic                                 expect_commit;
  logic         [  Log2nWidth-1:0]      released_log2n   [NUM_LINES][$];

  always_comb begin
    write_model_t model;
    logic         admit;

    write_model_next = write_model_q;
    expect_write     = 1'b0;
    expect_addr      = '0;
    expect_data      = '0;
    expect_commit    = 1'b0;
    model            = '0;
    admit            = 1'b0;

    for (int l = 0; l < NUM_LINES; l++) begin
      model = write_model_q[l];
      if (stage_valid && 32'(stage_line) == l) begin
        if (stage_first) begin
          admit = ((WordsWidth'(1) << LOG2N_MAX) - model.committed >= symbol_words(stage_log2n)) &&
              !que_wr_full[l];
          model.drops = model.drops + 3'(model.open) + 3'(!admit);
          model.open = admit;
          model.count = PosWidth'(1);
          model.base = model.commit_end;
          model.even = stage_value;
        end else if (model.open) begin
          model.count = model.count + 1'b1;
          if (!model.count[0]) begin
            expect_write = 1'b1;
            expect_addr = BufAddrWidth'({
              stage_line, PtrWidth'(model.base + PtrWidth'(model.count >> 1) - 1'b1)
            });
            expect_data = {stage_value, model.even};
          end else begin
            model.even = stage_value;
          end
          if (stage_last) begin
            expect_commit    = 1'b1;
            model.open       = 1'b0;
            model.commit_end = model.commit_end + PtrWidth'(symbol_words(stage_log2n));
            model.committed  = model.committed + symbol_words(stage_log2n);
          end
        end
      end
      if (ctl_line_cmd[l].soft_reset) begin
        model.drops = model.drops + 3'(model.open);
        model.open  = 1'b0;
      end
      if (rd_buf_sent.valid && !rd_buf_sent.ref_sym && 32'(rd_buf_sent.line) == l) begin
        model.committed = model.committed - symbol_words(rd_buf_sent.log2n);
      end
      if (rd_buf_skipped.valid && !rd_buf_skipped.ref_sym && 32'(rd_buf_skipped.line) == l) begin
        model.committed = model.committed - symbol_words(rd_buf_skipped.log2n);
      end
      write_model_next[l] = model;
    end
  end

  // Kept samples on their way to the line stage
  typedef struct packed {
    logic [LineWidth-1:0]   line;
    logic                   first;
    logic                   last;
    logic [Log2nWidth-1:0]  log2n;
    logic [TeqOutWidth-1:0] value;
  } kept_t;

  kept_t kept_queue[$];
  int    kept_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_queue.delete();
      kept_pending <= 0;
    end else begin
      if (stage_valid) begin
        a_stage_in_order :
        assert (kept_queue.size() != 0 && kept_queue[0] ==
        '{
            line: stage_line,
            first: stage_first,
            last: stage_last,
            log2n: stage_log2n,
            value: stage_value
        }
        )
        else $error("line stage sample out of order or not kept");
        if (kept_queue.size() != 0) begin
          void'(kept_queue.pop_front());
        end
      end
      for (int slot = 0; slot < SamplesPerBeatMax; slot++) begin
        if (teq_buf_valid && teq_buf_beat.tag[slot].keep) begin
          kept_queue.push_back(
              '{line: teq_buf_beat.tag[slot].line, first: teq_buf_beat.tag[slot].first_kept,
              last: teq_buf_beat.tag[slot].last_kept, log2n: teq_buf_beat.tag[slot].log2n,
              value: teq_buf_beat.sample[slot]});
        end
      end
      kept_pending <= kept_queue.size();
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_model_q <= '0;
      drop_pulses_q <= '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        released_log2n[l].delete();
      end
    end else begin
      write_model_q <= write_model_next;
      for (int l = 0; l < NUM_LINES; l++) begin
        drop_pulses_q[l] <= drop_pulses_q[l] + 3'(wr_ctl_drop[l]);
      end

      // Space comes back in commit order and only for committed symbols
      for (int l = 0; l < NUM_LINES; l++) begin
        if (rd_buf_sent.valid && !rd_buf_sent.ref_sym && 32'(rd_buf_sent.line) == l) begin
          a_sent_in_order :
          assert (released_log2n[l].size() != 0 && released_log2n[l][0] == rd_buf_sent.log2n)
          else $error("line %0d releases a symbol it did not commit next", l);
          if (released_log2n[l].size() != 0) begin
            void'(released_log2n[l].pop_front());
          end
        end
        if (rd_buf_skipped.valid && !rd_buf_skipped.ref_sym && 32'(rd_buf_skipped.line) == l) begin
          a_skipped_in_order :
          assert (released_log2n[l].size() != 0 && released_log2n[l][0] == rd_buf_skipped.log2n)
          else $error("line %0d skips a symbol it did not commit next", l);
          if (released_log2n[l].size() != 0) begin
            void'(released_log2n[l].pop_front());
          end
        end
        if (expect_commit && 32'(stage_line) == l) begin
          released_log2n[l].push_back(stage_log2n);
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  gmb_fft_user_t                 fft_user;
  logic                          fft_handshake;
  logic                          in_symbol_q;
  logic          [ PtrWidth-1:0] beat_index_q;
  logic          [LineWidth-1:0] symbol_tid_q;
  gmb_fft_user_t                 symbol_user_q;
  logic                          first_beat;

  assign fft_user      = m_fft_tuser;
  assign fft_handshake = m_fft_tvalid && m_fft_tready;
  assign first_beat    = fft_handshake && !in_symbol_q;

  // Symbol framing on the FFT stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol_q  <= 1'b0;
      beat_index_q <= '0;
    end else if (fft_handshake) begin
      in_symbol_q  <= !m_fft_tlast;
      beat_index_q <= m_fft_tlast ? '0 : beat_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      symbol_tid_q  <= m_fft_tid;
      symbol_user_q <= fft_user;
    end
  end

  a_fft_payload_held :
  assert property (rst_n && m_fft_tvalid && !m_fft_tready |=> m_fft_tvalid && $stable(
      {m_fft_tdata, m_fft_tid, m_fft_tuser, m_fft_tlast}
  ));

  a_fft_payload_known :
  assert property (m_fft_tvalid |-> !$isunknown(
      {m_fft_tdata, m_fft_tid, m_fft_tuser, m_fft_tlast}
  ));

  a_fft_last_at_length :
  assert property (fft_handshake |-> m_fft_tlast == (WordsWidth'(beat_index_q) == symbol_words(
      fft_user.log2n
  ) - 1'b1));

  a_fft_symbol_fields_stable :
  assert property (fft_handshake && in_symbol_q |->
      m_fft_tid == symbol_tid_q && fft_user == symbol_user_q);

  a_fft_log2n_range :
  assert property (m_fft_tvalid |->
      fft_user.log2n >= Log2nWidth'(Log2nMin) && fft_user.log2n <= Log2nWidth'(LOG2N_MAX));

  // Descriptors, once per symbol and in symbol order
  gmb_desc_t                     desc_slot_q  [DescSlots];
  logic      [DescSlotWidth-1:0] desc_head_q;
  logic      [DescSlotWidth-1:0] desc_tail_q;
  logic      [  DescSlotWidth:0] desc_count_q;
  gmb_desc_t                     desc_head;

  assign desc_head = desc_slot_q[desc_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_head_q  <= '0;
      desc_tail_q  <= '0;
      desc_count_q <= '0;
    end else begin
      if (buf_feq_desc_valid) begin
        desc_tail_q <= desc_tail_q + 1'b1;
      end
      if (first_beat) begin
        desc_head_q <= desc_head_q + 1'b1;
      end
      desc_count_q <= desc_count_q + (DescSlotWidth + 1)'(buf_feq_desc_valid)
          - (DescSlotWidth + 1)'(first_beat);
    end
  end

  always_ff @(posedge clk) begin
    if (buf_feq_desc_valid) begin
      desc_slot_q[desc_tail_q] <= buf_feq_desc;
    end
  end

  a_desc_only_when_ready :
  assert property (buf_feq_desc_valid |-> feq_buf_desc_ready);

  a_desc_known :
  assert property (buf_feq_desc_valid |-> !$isunknown(buf_feq_desc));

  a_desc_room :
  assert property (desc_count_q < (DescSlotWidth + 1)'(DescSlots));

  a_desc_before_symbol :
  assert property (first_beat |-> desc_count_q != '0);

  a_desc_matches_symbol :
  assert property (first_beat && desc_count_q != '0 |->
      desc_head.line == m_fft_tid && desc_head.tag == fft_user.tag
      && desc_head.log2n == fft_user.log2n);

  // Internal FIFOs never refuse a push
  a_commit_queue_room :
  assert property (queue_push |-> queue_push_ready);

  a_prefetch_room :
  assert property (prefetch_push |-> prefetch_push_ready);

  // Input contract: a spilled sample is taken before the next kept one
  a_spill_before_next_beat :
  assert property (spill_valid |->
      !(teq_buf_valid && (teq_buf_beat.tag[0].keep || teq_buf_beat.tag[1].keep)));

  // Table acknowledge within its bound
  logic [AckCounterWidth-1:0] ack_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_q <= '0;
    end else if (!ctl_ref_tbl_valid || ref_ctl_tbl_ack) begin
      ack_wait_q <= '0;
    end else begin
      ack_wait_q <= ack_wait_q + 1'b1;
    end
  end

  a_table_ack_bound :
  assert property (ack_wait_q < AckCounterWidth'(TableAckCyclesMax));

  a_table_ack_requested :
  assert property (ref_ctl_tbl_ack |-> ctl_ref_tbl_valid);

  // Per-line limits, regions and events
  logic      commit_s2;
  gmb_desc_t commit_desc_s2;
  logic      head_skip;
  logic      last_beat;

  assign head_skip = rd_que_pop && !rd_que_start;
  assign last_beat = fft_handshake && m_fft_tlast;

  // A commit's range is known in the next cycle, when its last word is
  // written, so the range is entered from that write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s2 <= 1'b0;
    end else begin
      commit_s2 <= wr_que_commit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_que_commit_valid) begin
      commit_desc_s2 <= wr_que_commit_desc;
    end
  end

  a_commit_writes_last_word :
  assert property (commit_s2 |-> wr_ram_write_s2);

  // Commit queue counts against the queue itself
  logic [QueueFillWidth-1:0] queue_count_sum;

  always_comb begin
    queue_count_sum = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      queue_count_sum = queue_count_sum + QueueFillWidth'(queue_count[l]);
    end
  end

  a_queue_count_sum :
  assert property (queue_count_sum == queue_fill);

  a_queue_one_push :
  assert property (!(wr_que_commit_valid && queue_ref_push != '0));

  // The queue's line counts rely on this
  a_queue_pop_valid :
  assert property (rd_que_pop |-> queue_head_valid);

  // Room held for the open symbol, and one queue entry per reference send
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_queue_line
    logic ref_owed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_owed_q <= 1'b0;
      end else if (ctl_line_cmd[l].ref_send) begin
        ref_owed_q <= 1'b1;
      end else if (queue_ref_push[l] || ctl_line_cmd[l].soft_reset) begin
        ref_owed_q <= 1'b0;
      end
    end

    a_queue_count_with_open :
    assert property (32'(queue_count[l]) + 32'(wr_que_open[l]) <= CommittedMax);

    a_ref_push_once :
    assert property (queue_ref_push[l] |-> ref_owed_q);

    a_ref_push_line :
    assert property (queue_ref_push[l] |-> queue_push_desc.line == LineWidth'(l)
        && queue_push_desc.tag.ref_sym);
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    logic [CountWidth-1:0]                 committed_q;
    logic [ SlotCount-1:0]                 slot_valid_q;
    logic [ SlotCount-1:0][  GenWidth-1:0] slot_gen_q;
    logic [ SlotCount-1:0][  SeqWidth-1:0] slot_seq_q;
    logic [ SlotCount-1:0][  PtrWidth-1:0] slot_start_q;
    logic [ SlotCount-1:0][WordsWidth-1:0] slot_words_q;
    logic [ SlotCount-1:0]                 slot_sent;
    logic [ SlotCount-1:0]                 slot_skipped;
    logic [ SlotCount-1:0]                 slot_overrun;
    logic [ SlotCount-1:0]                 slot_insert;
    logic                                  pushed;
    logic                                  popped;
    logic                                  data_sent;
    logic                                  data_skipped;
    logic                                  data_commit;
    logic [WordsWidth-1:0]                 commit_words;
    logic                                  write_here;
    logic [  PtrWidth-1:0]                 write_offset;

    assign pushed = queue_push && queue_push_desc.line == LineWidth'(l);
    assign popped = rd_que_pop && que_rd_head.line == LineWidth'(l);
    assign data_sent = last_beat && !fft_user.tag.ref_sym && m_fft_tid == LineWidth'(l);
    assign data_skipped = head_skip && !que_rd_head.tag.ref_sym
        && que_rd_head.line == LineWidth'(l);
    assign data_commit = commit_s2 && commit_desc_s2.line == LineWidth'(l);
    assign commit_words = symbol_words(commit_desc_s2.log2n);

    assign write_here = wr_ram_write_s2
        && (NUM_LINES == 1 || (32'(wr_ram_addr_s2) >> LOG2N_MAX) == l);
    assign write_offset = wr_ram_addr_s2[PtrWidth-1:0];

    always_comb begin
      slot_insert = '0;
      for (int unsigned slot = 0; slot < SlotCount; slot++) begin
        slot_sent[slot] = slot_valid_q[slot] && data_sent
            && slot_gen_q[slot] == fft_user.tag.gen && slot_seq_q[slot] == fft_user.tag.seq;
        slot_skipped[slot] = slot_valid_q[slot] && data_skipped
            && slot_gen_q[slot] == que_rd_head.tag.gen
            && slot_seq_q[slot] == que_rd_head.tag.seq;
        slot_overrun[slot] = slot_valid_q[slot] && write_here
            && WordsWidth'(PtrWidth'(write_offset - slot_start_q[slot])) < slot_words_q[slot];
        if (data_commit && !slot_valid_q[slot] && slot_insert == '0) begin
          slot_insert[slot] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_q  <= '0;
        slot_valid_q <= '0;
      end else begin
        committed_q  <= committed_q + CountWidth'(pushed) - CountWidth'(popped);
        slot_valid_q <= (slot_valid_q & ~slot_sent & ~slot_skipped) | slot_insert;
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned slot = 0; slot < SlotCount; slot++) begin
        if (slot_insert[slot]) begin
          slot_gen_q[slot]   <= commit_desc_s2.tag.gen;
          slot_seq_q[slot]   <= commit_desc_s2.tag.seq;
          slot_words_q[slot] <= commit_words;
          slot_start_q[slot] <= write_offset - PtrWidth'(commit_words) + 1'b1;
        end
      end
    end

    a_committed_limit :
    assert property (committed_q <= CountWidth'(CommittedMax));

    a_commit_has_slot :
    assert property (data_commit |-> slot_insert != '0);

    a_sent_was_committed :
    assert property (data_sent |-> slot_sent != '0);

    a_skipped_was_committed :
    assert property (data_skipped |-> slot_skipped != '0);

    // No write lands on committed data that has not left, so the write
    // pointer never passes the free pointer
    a_region_no_overrun :
    assert property (slot_overrun == '0);

    // A refused or abandoned symbol writes nothing more
    a_write_needs_open :
    assert property (write_here |-> $past(wr_que_open[l]));

    a_drop_owed_bound :
    assert property (drop_owed[l] != 2'b11);

    a_event_fields_zero :
    assert property (!buf_ctl_event[l].stuff_refused && !buf_ctl_event[l].bank_switched
        && !buf_ctl_event[l].offset_applied && !buf_ctl_event[l].frame_applied);

    // Interface assumption: the generation steps on the edge after a soft reset
    a_soft_reset_generation :
    assert property (rst_n && ctl_line_cmd[l].soft_reset |=> tim_ctl_status[l].gen == $past(
        tim_ctl_status[l].gen
    ) + 1'b1);

    c_line_full :
    cover property (committed_q == CountWidth'(CommittedMax));
  end

  c_backpressure :
  cover property (m_fft_tvalid && !m_fft_tready);

  c_reference_symbol :
  cover property (first_beat && fft_user.tag.ref_sym);

  c_skipped :
  cover property (rd_buf_skipped.valid);

  // Write side: every word of an admitted symbol is written once where it
  // belongs, nothing else is written, and whole symbols commit or drop
  a_stage_in_time :
  assert property (kept_pending <= 2 && (kept_pending != 2 || spill_valid));

  a_write_expected :
  assert property (wr_ram_write_s1 == expect_write);

  a_write_word :
  assert property (expect_write |-> wr_ram_addr_s1 == expect_addr && wr_ram_data_s1 == expect_data);

  a_commit_expected :
  assert property (wr_que_commit_valid == expect_commit);

  a_commit_line :
  assert property (expect_commit |->
      wr_que_commit_desc.line == stage_line && wr_que_commit_desc.log2n == stage_log2n &&
      !wr_que_commit_desc.tag.ref_sym);

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_write_line
    a_drops_counted :
    assert property (3'(write_model_q[l].drops - drop_pulses_q[l] - 3'(wr_ctl_drop[l])) ==
        3'(drop_owed[l]));

    a_open_follows :
    assert property (wr_que_open[l] == write_model_q[l].open);

    a_free_words :
    assert property (32'(free_words[l]) == (1 << LOG2N_MAX) - 32'(write_model_q[l].committed));
  end

endmodule

bind gmb_frm_buffer gmb_frm_buffer_chk #(
    .NUM_LINES(NUM_LINES),
    .LOG2N_MAX(LOG2N_MAX)
) u_gmb_frm_buffer_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .teq_buf_valid      (teq_buf_valid),
    .teq_buf_beat       (teq_buf_beat),
    .ctl_line_cmd       (ctl_line_cmd),
    .tim_ctl_status     (tim_ctl_status),
    .m_fft_tvalid       (m_fft_tvalid),
    .m_fft_tready       (m_fft_tready),
    .m_fft_tdata        (m_fft_tdata),
    .m_fft_tid          (m_fft_tid),
    .m_fft_tuser        (m_fft_tuser),
    .m_fft_tlast        (m_fft_tlast),
    .buf_feq_desc_valid (buf_feq_desc_valid),
    .buf_feq_desc       (buf_feq_desc),
    .feq_buf_desc_ready (feq_buf_desc_ready),
    .ctl_ref_tbl_valid  (ctl_ref_tbl_valid),
    .ref_ctl_tbl_ack    (ref_ctl_tbl_ack),
    .buf_ctl_event      (buf_ctl_event),
    .rd_que_pop         (rd_que_pop),
    .rd_que_start       (rd_que_start),
    .que_rd_head        (que_rd_head),
    .wr_que_commit_valid(wr_que_commit_valid),
    .wr_que_commit_desc (wr_que_commit_desc),
    .wr_que_open        (wr_que_open),
    .wr_ram_write_s2    (buf_ram_we_s2),
    .wr_ram_addr_s2     (buf_ram_addr_s2),
    .rd_buf_skipped     (rd_buf_skipped),
    .queue_push         (u_queue.push_valid),
    .queue_push_desc    (u_queue.push_desc),
    .queue_push_ready   (u_queue.push_ready),
    .prefetch_push      (u_read.issued_s1),
    .prefetch_push_ready(u_read.prefetch_in_ready),
    .spill_valid        (u_write.spill_valid_q),
    .drop_owed          (u_write.drop_owed_q),
    .queue_fill         (u_queue.queue_fill),
    .queue_count        (u_queue.count_q),
    .queue_ref_push     (u_queue.ref_push),
    .queue_head_valid   (que_rd_head_valid),
    .stage_valid        (u_write.sample_valid_s1),
    .stage_line         (u_write.sample_s1.line),
    .stage_first        (u_write.sample_s1.first),
    .stage_last         (u_write.sample_s1.last),
    .stage_log2n        (u_write.sample_s1.log2n),
    .stage_value        (u_write.sample_s1.value),
    .wr_ram_write_s1    (u_write.wr_ram_write_s1),
    .wr_ram_addr_s1     (u_write.wr_ram_addr_s1),
    .wr_ram_data_s1     (u_write.wr_ram_data_s1),
    .que_wr_full        (u_write.que_wr_full),
    .rd_buf_sent        (rd_buf_sent),
    .wr_ctl_drop        (u_write.wr_ctl_drop),
    .free_words         (u_write.free_words_q)
);
