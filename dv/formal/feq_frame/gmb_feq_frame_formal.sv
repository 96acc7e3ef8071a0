// Proof harness for the FEQ framing of the FFT return stream

module gmb_feq_frame_formal
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter  int unsigned NUM_LINES  = 2,
    parameter  int unsigned LOG2N_MAX  = 10,
    parameter  int unsigned DESC_DEPTH = 4,
    localparam int unsigned AgeWidth   = $clog2(DESC_DEPTH),
    localparam int unsigned BeatsWidth = ToneIndexWidth + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_fft_tvalid,
    input logic [2*ToneWidth-1:0] s_fft_tdata,
    input logic                   s_fft_tlast,

    input logic tone_slot,
    input logic tbl_slot_claim,
    input logic out_room,

    input logic                     desc_match_found,
    input logic      [AgeWidth-1:0] desc_match_age,
    input gmb_desc_t                desc_head,

    input logic         rec_head_valid,
    input gmb_feq_rec_t rec_head,

    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    input logic           [NUM_LINES-1:0] line_writes_pending,
    input logic           [NUM_LINES-1:0] line_wants_reference,
    input gmb_feq_flags_t                 sym_flags
);

  localparam logic [2:0] FrameHead = 3'd0;
  localparam logic [2:0] FrameRetire = 3'd1;
  localparam logic [2:0] FrameRecord = 3'd2;
  localparam logic [2:0] FrameTones = 3'd3;
  localparam logic [2:0] FrameDiscard = 3'd4;

  logic                            s_fft_tready;
  logic                            desc_pop;
  logic           [ LineWidth-1:0] rec_line;
  logic                            rec_pop;
  logic                            sym_start;
  logic           [ LineWidth-1:0] sym_line;
  logic                            sym_reference;
  logic           [EpochWidth-1:0] sym_epoch;
  logic                            sym_active;
  logic                            active_coef_writes;
  logic                            tone_valid;
  logic                            reference_valid;
  gmb_feq_tone_t                   tone;
  logic                            tone_bank;
  gmb_feq_event_t                  feq_ctl_event;
  logic           [ NUM_LINES-1:0] feq_ctl_load_swapped;
  logic           [ NUM_LINES-1:0] feq_ctl_load_bank;
  logic           [ NUM_LINES-1:0] feq_ctl_load_armed;

  gmb_feq_framing #(
      .NUM_LINES (NUM_LINES),
      .LOG2N_MAX (LOG2N_MAX),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_framing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_fft_tvalid        (s_fft_tvalid),
      .s_fft_tready        (s_fft_tready),
      .s_fft_tdata         (s_fft_tdata),
      .s_fft_tlast         (s_fft_tlast),
      .tone_slot           (tone_slot),
      .tbl_slot_claim      (tbl_slot_claim),
      .out_room            (out_room),
      .desc_match_found    (desc_match_found),
      .desc_match_age      (desc_match_age),
      .desc_head           (desc_head),
      .desc_pop            (desc_pop),
      .rec_line            (rec_line),
      .rec_head_valid      (rec_head_valid),
      .rec_head            (rec_head),
      .rec_pop             (rec_pop),
      .ctl_line_cmd        (ctl_line_cmd),
      .tim_ctl_status      (tim_ctl_status),
      .line_writes_pending (line_writes_pending),
      .line_wants_reference(line_wants_reference),
      .sym_start           (sym_start),
      .sym_line            (sym_line),
      .sym_reference       (sym_reference),
      .sym_epoch           (sym_epoch),
      .sym_flags           (sym_flags),
      .sym_active          (sym_active),
      .active_coef_writes  (active_coef_writes),
      .tone_valid          (tone_valid),
      .reference_valid     (reference_valid),
      .tone                (tone),
      .tone_bank           (tone_bank),
      .feq_ctl_event       (feq_ctl_event),
      .feq_ctl_load_swapped(feq_ctl_load_swapped),
      .feq_ctl_load_bank   (feq_ctl_load_bank),
      .feq_ctl_load_armed  (feq_ctl_load_armed)
  );

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // The FFT engine holds a beat until it is taken
  logic                   accept;
  logic                   held_q;
  logic [2*ToneWidth-1:0] held_data_q;
  logic                   held_last_q;

  assign accept = s_fft_tvalid && s_fft_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= s_fft_tvalid && !s_fft_tready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= s_fft_tdata;
    held_last_q <= s_fft_tlast;
  end

  always_comb begin
    if (held_q) begin
      assume (s_fft_tvalid && s_fft_tdata == held_data_q && s_fft_tlast == held_last_q);
    end
  end

  // Position in the returned symbol: beats taken since the last TLAST
  logic [BeatsWidth-1:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (accept) begin
      beats_q <= s_fft_tlast ? '0 : (beats_q == '1 ? beats_q : beats_q + 1'b1);
    end
  end

  // Descriptor lookup
  // We latch the match at the symbol's first beat and count the retired
  // descriptors. The symbol's size comes from the descriptor retired last.
  logic                      found_q;
  logic [      AgeWidth-1:0] age_q;
  logic [        AgeWidth:0] pops_q;
  logic [ToneIndexWidth-1:0] last_index_q;
  logic [ToneIndexWidth-1:0] head_last_index;
  logic [    Log2nWidth-1:0] head_size;

  always_comb begin
    head_size = desc_head.log2n;
    if (head_size < Log2nWidth'(Log2nMin)) begin
      head_size = Log2nWidth'(Log2nMin);
    end
    if (head_size > Log2nWidth'(LOG2N_MAX)) begin
      head_size = Log2nWidth'(LOG2N_MAX);
    end
    head_last_index = (ToneIndexWidth'(1) << (head_size - 1'b1)) - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q      <= 1'b0;
      age_q        <= '0;
      pops_q       <= '0;
      last_index_q <= '0;
    end else begin
      if (u_framing.state_q == FrameHead && s_fft_tvalid) begin
        found_q <= desc_match_found;
        age_q   <= desc_match_age;
        pops_q  <= '0;
      end else if (desc_pop) begin
        pops_q       <= pops_q + 1'b1;
        last_index_q <= head_last_index;
      end
    end
  end

  // Tones of the symbol
  logic [BeatsWidth-1:0] tones_q;
  logic                  tone_out;

  assign tone_out = tone_valid || reference_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tones_q <= '0;
    end else if (sym_start) begin
      tones_q <= '0;
    end else if (tone_out) begin
      tones_q <= tones_q + 1'b1;
    end
  end

  // Events one cycle after their cause
  logic expect_short_q;
  logic expect_long_q;
  logic expect_unmatched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_short_q     <= 1'b0;
      expect_long_q      <= 1'b0;
      expect_unmatched_q <= 1'b0;
    end else begin
      expect_short_q     <= tone_out && s_fft_tlast && tones_q != BeatsWidth'(last_index_q);
      expect_long_q      <= tone_out && !s_fft_tlast && tones_q == BeatsWidth'(last_index_q);
      expect_unmatched_q <= u_framing.state_q == FrameRetire && !found_q;
    end
  end

  // A symbol is matched, looked up and started only at its first beat,
  // so the framing finds the next symbol after any fault
  a_start_at_first_beat :
  assert property (@(posedge clk) !rst_n ||
      !(u_framing.state_q inside {FrameHead, FrameRetire, FrameRecord}) || beats_q == '0);

  logic tlast_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_taken_q <= 1'b0;
    end else begin
      tlast_taken_q <= accept && s_fft_tlast;
    end
  end

  a_head_after_tlast :
  assert property (@(posedge clk) !rst_n || !tlast_taken_q || u_framing.state_q == FrameHead);

  a_start_after_match :
  assert property (@(posedge clk) !rst_n || !sym_start ||
      (found_q && pops_q == (AgeWidth + 1)'(age_q) + 1'b1));

  a_retire_only_matched :
  assert property (@(posedge clk) !rst_n || !desc_pop ||
      (found_q && pops_q <= (AgeWidth + 1)'(age_q)));

  // Every beat taken while the symbol runs is one tone, at its own index
  a_tone_per_beat :
  assert property (@(posedge clk) !rst_n ||
      tone_out == (accept && u_framing.state_q == FrameTones));

  a_tone_in_order :
  assert property (@(posedge clk) !rst_n || !tone_out ||
      (tone.index == ToneIndexWidth'(tones_q) && tones_q == beats_q &&
       tone.y_re == s_fft_tdata[ToneWidth-1:0] && tone.y_im == s_fft_tdata[2*ToneWidth-1:ToneWidth]));

  a_tone_within_symbol :
  assert property (@(posedge clk) !rst_n || !tone_out || tones_q <= BeatsWidth'(last_index_q));

  // The symbol closes at its TLAST or its last tone, whichever comes first
  a_tone_last :
  assert property (@(posedge clk) !rst_n || !tone_out ||
      (tone.last == (s_fft_tlast || tones_q == BeatsWidth'(last_index_q)) &&
       tone.error == (s_fft_tlast && tones_q != BeatsWidth'(last_index_q))));

  a_events :
  assert property (@(posedge clk) !rst_n ||
      (feq_ctl_event.sym_short == expect_short_q && feq_ctl_event.sym_long == expect_long_q &&
       feq_ctl_event.sym_unmatched == expect_unmatched_q));

  // Helpers that make the proof inductive
  a_index_follows :
  assert property (@(posedge clk) !rst_n || (
      u_framing.state_q inside {FrameHead, FrameRetire, FrameRecord, FrameTones, FrameDiscard} &&
      (u_framing.state_q != FrameTones || (
          u_framing.index_q == ToneIndexWidth'(tones_q) && tones_q == beats_q &&
          tones_q <= BeatsWidth'(last_index_q) && u_framing.last_index_q == last_index_q)) &&
      (u_framing.state_q != FrameRetire || (
          u_framing.match_found_q == found_q &&
          (!found_q || 32'(pops_q) + 32'(u_framing.skip_q) == 32'(age_q)))) &&
      (u_framing.state_q != FrameRecord || (found_q && pops_q == (AgeWidth + 1)'(age_q) + 1'b1 &&
          u_framing.last_index_q == last_index_q)) &&
      (u_framing.last_index_q == ToneIndexWidth'(255) || u_framing.last_index_q == ToneIndexWidth'(511) ||
       u_framing.last_index_q == '0)));

endmodule
