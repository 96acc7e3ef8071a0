// Checker for gmb_feq

module gmb_feq_chk
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter  int unsigned NUM_LINES     = 1,
    parameter  int unsigned LOG2N_MAX     = 14,
    parameter  int unsigned DESC_DEPTH    = 8,
    localparam int unsigned AgeWidth      = $clog2(DESC_DEPTH),
    localparam int unsigned DescFillWidth = $clog2(DESC_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_fft_tvalid,
    input logic                   s_fft_tready,
    input logic [2*ToneWidth-1:0] s_fft_tdata,
    input logic [  LineWidth-1:0] s_fft_tid,
    input logic [SymTagWidth-1:0] s_fft_tuser,
    input logic                   s_fft_tlast,

    input logic                              m_dmp_tvalid,
    input logic                              m_dmp_tready,
    input logic [  2*EqWidth+2*ErrWidth-1:0] m_dmp_tdata,
    input logic [             LineWidth-1:0] m_dmp_tid,
    input logic [ToneIndexWidth+BitsWidth:0] m_dmp_tuser,
    input logic                              m_dmp_tlast,

    input logic                 buf_feq_desc_valid,
    input logic                 feq_buf_desc_ready,
    input logic [NUM_LINES-1:0] rec_overflow,

    input gmb_desc_t                     buf_feq_desc,
    input logic                          desc_match_found,
    input logic      [     AgeWidth-1:0] desc_match_age,
    input logic                          desc_pop,
    input gmb_desc_t                     desc_head,
    input logic      [DescFillWidth-1:0] desc_fill,
    input logic      [              2:0] frame_state,
    input logic                          frame_match_found,
    input logic      [     AgeWidth-1:0] frame_skip,

    input logic                                tone_valid,
    input logic           [     LineWidth-1:0] tone_line,
    input logic           [ToneIndexWidth-1:0] tone_index,
    input logic                                tone_last,
    input logic                                tone_error,
    input logic                                reference_valid,
    input gmb_feq_event_t                      feq_ctl_event,
    input logic                                beat_valid,
    input logic                                out_in_ready,

    input logic coef_tone_read,
    input logic coef_window_access,
    input logic load_tone_read,
    input logic load_window_access,

    input logic ctl_fcoef_tbl_valid,
    input logic fcoef_ctl_tbl_ack,
    input logic ctl_fload_tbl_valid,
    input logic fload_ctl_tbl_ack,
    input logic ctl_fgain_tbl_valid,
    input logic fgain_ctl_tbl_ack,

    input logic                         tone_slot,
    input logic                         write_coef,
    input logic                         write_acc,
    input logic                         sym_start,
    input logic         [LineWidth-1:0] sym_line,
    input logic         [NUM_LINES-1:0] line_writes_pending,
    input logic                         done_valid,
    input logic         [LineWidth-1:0] done_line,
    input logic                         adapt_error_valid,
    input gmb_tbl_req_t                 ctl_tbl_req,
    input logic         [NUM_LINES-1:0] line_coef_busy
);

  localparam int unsigned AckWait = TableAckCyclesMax;
  localparam int unsigned IndexLow = BitsWidth + 1;

  typedef struct packed {
    logic [LineWidth-1:0]      line;
    logic [ToneIndexWidth-1:0] index;
    logic                      last;
  } issued_t;

  logic                         dmp_transfer;
  logic    [ToneIndexWidth-1:0] dmp_index;
  issued_t                      issued_queue  [$];
  logic                         issue_first_q;
  logic    [ToneIndexWidth-1:0] issue_index_q;
  logic                         out_first_q;
  logic    [ToneIndexWidth-1:0] out_index_q;

  assign dmp_transfer = m_dmp_tvalid && m_dmp_tready;
  assign dmp_index = m_dmp_tuser[IndexLow+:ToneIndexWidth];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Streams
  a_fft_payload_held :
  assert property (rst_n && s_fft_tvalid && !s_fft_tready |=> s_fft_tvalid && $stable(
      {s_fft_tdata, s_fft_tid, s_fft_tuser, s_fft_tlast}
  ));

  a_dmp_payload_held :
  assert property (rst_n && m_dmp_tvalid && !m_dmp_tready |=> m_dmp_tvalid && $stable(
      {m_dmp_tdata, m_dmp_tid, m_dmp_tuser, m_dmp_tlast}
  ));

  a_dmp_payload_known :
  assert property (m_dmp_tvalid |-> !$isunknown(
      {m_dmp_tdata, m_dmp_tid, m_dmp_tuser, m_dmp_tlast}
  ));

  a_fft_ready_spaced :
  assert property (s_fft_tready |=> !s_fft_tready);

  a_tone_spaced :
  assert property (tone_valid |=> !tone_valid);

  // Stores
  a_desc_push_taken :
  assert property (buf_feq_desc_valid |-> feq_buf_desc_ready);

  a_records_kept :
  assert property (rec_overflow == '0);

  a_out_fifo_room :
  assert property (beat_valid |-> out_in_ready);

  // One access per RAM and cycle
  a_coef_ram_single :
  assert property (!(coef_tone_read && coef_window_access));

  a_load_ram_single :
  assert property (!(load_tone_read && load_window_access));

  // Table windows answer once and in time
  a_fcoef_ack_in_time :
  assert property (rst_n && $rose(ctl_fcoef_tbl_valid) |-> ##[0:AckWait] fcoef_ctl_tbl_ack);

  a_fload_ack_in_time :
  assert property (rst_n && $rose(ctl_fload_tbl_valid) |-> ##[0:AckWait] fload_ctl_tbl_ack);

  a_fgain_ack_in_time :
  assert property (rst_n && $rose(ctl_fgain_tbl_valid) |-> ##[0:AckWait] fgain_ctl_tbl_ack);

  a_fcoef_ack_pulse :
  assert property (fcoef_ctl_tbl_ack |-> ctl_fcoef_tbl_valid ##1 !fcoef_ctl_tbl_ack);

  a_fload_ack_pulse :
  assert property (fload_ctl_tbl_ack |-> ctl_fload_tbl_valid ##1 !fload_ctl_tbl_ack);

  a_fgain_ack_pulse :
  assert property (fgain_ctl_tbl_ack |-> ctl_fgain_tbl_valid ##1 !fgain_ctl_tbl_ack);

  // Adaptation write-back
  a_write_second_cycle :
  assert property ((write_coef || write_acc) |-> !tone_slot);

  a_start_drained :
  assert property (sym_start |-> !line_writes_pending[sym_line]);

  a_done_pending :
  assert property (done_valid |-> line_writes_pending[done_line]);

  a_error_aligned :
  assert property (adapt_error_valid == beat_valid);

  a_coef_write_idle :
  assert property (ctl_fcoef_tbl_valid && ctl_tbl_req.write |-> !line_coef_busy[ctl_tbl_req.line]);

  c_adapt_write :
  cover property (write_coef && write_acc);

  // Tone order into the pipeline and out to the demapper
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_first_q <= 1'b1;
      issue_index_q <= '0;
      out_first_q   <= 1'b1;
      out_index_q   <= '0;
      issued_queue.delete();
    end else begin
      if (tone_valid) begin
        a_issue_order :
        assert (tone_index == (issue_first_q ? '0 : issue_index_q + 1'b1))
        else $error("tone %0d issued after %0d", tone_index, issue_index_q);
        issue_first_q <= tone_last;
        issue_index_q <= tone_index;
        issued_queue.push_back('{line: tone_line, index: tone_index, last: tone_last});
      end
      if (dmp_transfer) begin
        a_beat_issued :
        assert (issued_queue.size() > 0)
        else $error("demapper beat without a tone");
        if (issued_queue.size() > 0) begin
          automatic issued_t issued_head = issued_queue.pop_front();
          a_beat_matches_tone :
          assert (issued_head.line == m_dmp_tid && issued_head.index == dmp_index
                  && issued_head.last == m_dmp_tlast)
          else
            $error(
                "beat line %0d tone %0d last %0b, issued %0d %0d %0b",
                m_dmp_tid,
                dmp_index,
                m_dmp_tlast,
                issued_head.line,
                issued_head.index,
                issued_head.last
            );
        end
        a_beat_order :
        assert (dmp_index == (out_first_q ? '0 : out_index_q + 1'b1))
        else $error("beat tone %0d after %0d", dmp_index, out_index_q);
        out_first_q <= m_dmp_tlast;
        out_index_q <= dmp_index;
      end
    end
  end

  // Descriptor matching
  // The framing states are encoded in declaration order, so the look-up
  // state is 0 and the retire state is 1.
  localparam logic [2:0] FrameHead = 3'd0;
  localparam logic [2:0] FrameRetire = 3'd1;

  gmb_desc_t                     desc_copy    [$];
  logic                          lookup;
  logic      [    LineWidth-1:0] sym_line_q;
  logic      [  SymTagWidth-1:0] sym_tag_q;
  logic      [     AgeWidth-1:0] sym_age_q;
  logic      [DescFillWidth-1:0] retired_q;
  logic                          head_matches;

  assign lookup = (frame_state == FrameHead) && s_fft_tvalid;
  assign head_matches = (desc_head.line == sym_line_q) && (desc_head.tag == sym_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_copy.delete();
      sym_age_q <= '0;
      retired_q <= '0;
    end else begin
      if (desc_pop && desc_copy.size() != 0) begin
        void'(desc_copy.pop_front());
      end
      if (buf_feq_desc_valid && feq_buf_desc_ready) begin
        desc_copy.push_back(buf_feq_desc);
      end
      if (lookup) begin
        sym_age_q <= desc_match_age;
        retired_q <= '0;
      end else if (desc_pop) begin
        retired_q <= retired_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      sym_line_q <= s_fft_tid;
      sym_tag_q  <= s_fft_tuser;
    end
  end

  a_desc_copy_fill :
  assert property (32'(desc_fill) == desc_copy.size());

  a_desc_lookup_latched :
  assert property (lookup |=> frame_match_found == $past(
      desc_match_found
  ) && frame_skip == $past(
      desc_match_age
  ));

  a_desc_pop_not_empty :
  assert property (desc_pop |-> desc_fill != '0);

  a_desc_in_order :
  assert property (desc_pop && desc_copy.size() != 0 |-> desc_head == desc_copy[0]);

  a_desc_pop_in_retire :
  assert property (desc_pop |-> frame_state == FrameRetire && frame_match_found);

  a_desc_retire_count :
  assert property (desc_pop |-> retired_q <= DescFillWidth'(sym_age_q));

  a_desc_skipped_unmatched :
  assert property (desc_pop && frame_skip != '0 |-> !head_matches);

  a_desc_retired_matches :
  assert property (desc_pop && frame_skip == '0 |-> head_matches);

  a_desc_skip_count :
  assert property (desc_pop |-> (frame_skip != '0) == (retired_q != DescFillWidth'(sym_age_q)));

  // Framing of the return stream
  // The framing states after retire are record, tones and discard, again in
  // declaration order.
  localparam logic [2:0] FrameRecord = 3'd2;
  localparam logic [2:0] FrameTones = 3'd3;
  localparam int unsigned BeatsWidth = ToneIndexWidth + 1;

  logic                      fft_accept;
  logic                      frame_tone;
  logic [    BeatsWidth-1:0] beats_q;
  logic [ToneIndexWidth-1:0] last_index_q;
  logic [    Log2nWidth-1:0] head_size;
  logic                      tlast_taken_q;
  logic                      expect_short_q;
  logic                      expect_long_q;

  assign fft_accept = s_fft_tvalid && s_fft_tready;
  assign frame_tone = tone_valid || reference_valid;

  always_comb begin
    head_size = desc_head.log2n;
    if (head_size < Log2nWidth'(Log2nMin)) begin
      head_size = Log2nWidth'(Log2nMin);
    end
    if (head_size > Log2nWidth'(LOG2N_MAX)) begin
      head_size = Log2nWidth'(LOG2N_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q        <= '0;
      last_index_q   <= '0;
      tlast_taken_q  <= 1'b0;
      expect_short_q <= 1'b0;
      expect_long_q  <= 1'b0;
    end else begin
      if (fft_accept) begin
        beats_q <= s_fft_tlast ? '0 : (beats_q == '1 ? beats_q : beats_q + 1'b1);
      end
      if (desc_pop && frame_skip == '0) begin
        last_index_q <= (ToneIndexWidth'(1) << (head_size - 1'b1)) - 1'b1;
      end
      tlast_taken_q  <= fft_accept && s_fft_tlast;
      expect_short_q <= frame_tone && s_fft_tlast && beats_q != BeatsWidth'(last_index_q);
      expect_long_q  <= frame_tone && !s_fft_tlast && beats_q == BeatsWidth'(last_index_q);
    end
  end

  a_frame_start_at_first_beat :
  assert property (frame_state inside {FrameHead, FrameRetire, FrameRecord} |-> beats_q == '0);

  a_frame_head_after_tlast :
  assert property (tlast_taken_q |-> frame_state == FrameHead);

  a_frame_tone_per_beat :
  assert property (frame_tone == (fft_accept && frame_state == FrameTones));

  a_frame_tone_position :
  assert property (frame_tone |-> beats_q <= BeatsWidth'(last_index_q) &&
      (!tone_valid || BeatsWidth'(tone_index) == beats_q));

  a_frame_tone_last :
  assert property (tone_valid |->
      tone_last == (s_fft_tlast || beats_q == BeatsWidth'(last_index_q)) &&
      tone_error == (s_fft_tlast && beats_q != BeatsWidth'(last_index_q)));

  a_frame_events :
  assert property (feq_ctl_event.sym_short == expect_short_q &&
      feq_ctl_event.sym_long == expect_long_q);

  // Reach
  c_fft_stalled_by_demapper :
  cover property (m_dmp_tvalid && !m_dmp_tready && s_fft_tvalid && !s_fft_tready);

  c_window_bubble :
  cover property (coef_window_access && s_fft_tvalid);

endmodule

bind gmb_feq gmb_feq_chk #(
    .NUM_LINES (NUM_LINES),
    .LOG2N_MAX (LOG2N_MAX),
    .DESC_DEPTH(DESC_DEPTH)
) u_gmb_feq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_fft_tvalid(s_fft_tvalid),
    .s_fft_tready(s_fft_tready),
    .s_fft_tdata(s_fft_tdata),
    .s_fft_tid(s_fft_tid),
    .s_fft_tuser(s_fft_tuser),
    .s_fft_tlast(s_fft_tlast),
    .m_dmp_tvalid(m_dmp_tvalid),
    .m_dmp_tready(m_dmp_tready),
    .m_dmp_tdata(m_dmp_tdata),
    .m_dmp_tid(m_dmp_tid),
    .m_dmp_tuser(m_dmp_tuser),
    .m_dmp_tlast(m_dmp_tlast),
    .buf_feq_desc_valid(buf_feq_desc_valid),
    .feq_buf_desc_ready(feq_buf_desc_ready),
    .rec_overflow(rec_overflow),
    .buf_feq_desc(buf_feq_desc),
    .desc_match_found(desc_match_found),
    .desc_match_age(desc_match_age),
    .desc_pop(desc_pop),
    .desc_head(desc_head),
    .desc_fill(desc_fill),
    .frame_state(u_framing.state_q),
    .frame_match_found(u_framing.match_found_q),
    .frame_skip(u_framing.skip_q),
    .tone_valid(tone_valid),
    .tone_line(tone.line),
    .tone_index(tone.index),
    .tone_last(tone.last),
    .tone_error(tone.error),
    .reference_valid(reference_valid),
    .feq_ctl_event(feq_ctl_event),
    .beat_valid(beat_valid),
    .out_in_ready(out_in_ready),
    .coef_tone_read(u_tables.tone_read),
    .coef_window_access(u_tables.coef_serve),
    .load_tone_read(u_tables.tone_read),
    .load_window_access(u_tables.load_serve),
    .ctl_fcoef_tbl_valid(ctl_fcoef_tbl_valid),
    .fcoef_ctl_tbl_ack(fcoef_ctl_tbl_ack),
    .ctl_fload_tbl_valid(ctl_fload_tbl_valid),
    .fload_ctl_tbl_ack(fload_ctl_tbl_ack),
    .ctl_fgain_tbl_valid(ctl_fgain_tbl_valid),
    .fgain_ctl_tbl_ack(fgain_ctl_tbl_ack),
    .tone_slot(tone_slot_q),
    .write_coef(write_coef),
    .write_acc(write_acc),
    .sym_start(sym_start),
    .sym_line(sym_line),
    .line_writes_pending(line_writes_pending),
    .done_valid(done_valid),
    .done_line(done.line),
    .adapt_error_valid  (u_adapt.valid_q[u_adapt.StageError] && !u_adapt.side_q[u_adapt.StageError].flags.reference_symbol),
    .ctl_tbl_req(ctl_tbl_req),
    .line_coef_busy(line_coef_busy)
);
