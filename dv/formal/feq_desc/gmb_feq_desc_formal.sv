// Proof harness for the FEQ descriptor FIFO and its framing logic

module gmb_feq_desc_formal
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter  int unsigned NUM_LINES  = 2,
    parameter  int unsigned LOG2N_MAX  = 10,
    parameter  int unsigned DESC_DEPTH = 4,
    localparam int unsigned AgeWidth   = $clog2(DESC_DEPTH),
    localparam int unsigned FillWidth  = $clog2(DESC_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic      buf_feq_desc_valid,
    input gmb_desc_t buf_feq_desc,

    input logic                           s_fft_tvalid,
    input logic         [2*ToneWidth-1:0] s_fft_tdata,
    input logic                           s_fft_tlast,
    input logic         [  LineWidth-1:0] s_fft_tid,
    input gmb_sym_tag_t                   s_fft_tuser,

    input logic tone_slot,
    input logic tbl_slot_claim,
    input logic out_room,

    input logic         rec_head_valid,
    input gmb_feq_rec_t rec_head,

    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    input logic token_pick
);

  // Encodings of the framing states
  localparam logic [2:0] FrameHead = 3'd0;
  localparam logic [2:0] FrameRetire = 3'd1;

  logic                           feq_buf_desc_ready;
  logic                           desc_match_found;
  logic           [ AgeWidth-1:0] desc_match_age;
  logic                           desc_pop;
  gmb_desc_t                      desc_head;
  logic           [FillWidth-1:0] desc_fill;
  logic                           s_fft_tready;
  logic           [LineWidth-1:0] rec_line;
  logic                           rec_pop;
  logic                           tone_valid;
  gmb_feq_tone_t                  tone;
  logic                           tone_bank;
  gmb_feq_event_t                 feq_ctl_event;
  logic           [NUM_LINES-1:0] feq_ctl_load_swapped;
  logic           [NUM_LINES-1:0] feq_ctl_load_bank;
  logic           [NUM_LINES-1:0] feq_ctl_load_armed;

  gmb_feq_desc #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk               (clk),
      .rst_n             (rst_n),
      .buf_feq_desc_valid(buf_feq_desc_valid),
      .buf_feq_desc      (buf_feq_desc),
      .feq_buf_desc_ready(feq_buf_desc_ready),
      .match_line        (s_fft_tid),
      .match_tag         (s_fft_tuser),
      .match_found       (desc_match_found),
      .match_age         (desc_match_age),
      .desc_pop          (desc_pop),
      .desc_head         (desc_head),
      .desc_fill         (desc_fill)
  );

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
      .tone_valid          (tone_valid),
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

  logic push;

  assign push = buf_feq_desc_valid && feq_buf_desc_ready;

  // Tracked descriptor
  logic                      token_valid_q;
  gmb_desc_t                 token_desc_q;
  logic      [FillWidth-1:0] token_ahead_q;
  logic                      token_pop;

  assign token_pop = token_valid_q && desc_pop && (token_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_ahead_q <= '0;
    end else if (token_pop) begin
      token_valid_q <= 1'b0;
    end else if (!token_valid_q && push && token_pick) begin
      token_valid_q <= 1'b1;
      token_ahead_q <= desc_fill - FillWidth'(desc_pop);
    end else if (token_valid_q && desc_pop) begin
      token_ahead_q <= token_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!token_valid_q && push && token_pick) begin
      token_desc_q <= buf_feq_desc;
    end
  end

  // Symbol being matched, as the framing logic saw it at its first tone
  logic                         lookup;
  logic                         sym_found_q;
  logic         [LineWidth-1:0] sym_line_q;
  gmb_sym_tag_t                 sym_tag_q;
  logic         [ AgeWidth-1:0] sym_age_q;
  logic         [FillWidth-1:0] retired_q;
  logic                         head_matches;

  assign lookup = (u_framing.state_q == FrameHead) && s_fft_tvalid;
  assign head_matches = (desc_head.line == sym_line_q) && (desc_head.tag == sym_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_found_q <= 1'b0;
      sym_age_q   <= '0;
      retired_q   <= '0;
    end else if (lookup) begin
      sym_found_q <= desc_match_found;
      sym_age_q   <= desc_match_age;
      retired_q   <= '0;
    end else if (desc_pop) begin
      retired_q <= retired_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      sym_line_q <= s_fft_tid;
      sym_tag_q  <= s_fft_tuser;
    end
  end

  // Invariants for induction
  // They state where the tracked descriptor and the match sit while the
  // framing logic retires descriptors, so that every property is inductive.
  localparam logic [2:0] FrameLast = 3'd4;

  gmb_desc_t                  desc_entry    [DESC_DEPTH];
  logic      [DESC_DEPTH-1:0] entry_matches;

  for (genvar slot = 0; slot < DESC_DEPTH; slot++) begin : g_entry
    assign desc_entry[slot] = u_desc.entry_q[slot];
    assign entry_matches[slot] = (desc_entry[slot].line == sym_line_q) &&
        (desc_entry[slot].tag == sym_tag_q);
  end

  logic retiring;
  logic [DESC_DEPTH-1:0] older_mask;

  assign retiring   = (u_framing.state_q == FrameRetire) && sym_found_q;
  assign older_mask = (DESC_DEPTH'(1) << u_framing.skip_q) - 1'b1;

  a_state_range :
  assert property (@(posedge clk) !rst_n || u_framing.state_q <= FrameLast);

  a_found_latched :
  assert property (@(posedge clk) !rst_n || u_framing.match_found_q == sym_found_q);

  a_retire_progress :
  assert property (@(posedge clk) !rst_n || !retiring ||
      retired_q + FillWidth'(u_framing.skip_q) == FillWidth'(sym_age_q));

  a_match_inside :
  assert property (@(posedge clk) !rst_n || !retiring || FillWidth'(u_framing.skip_q) < desc_fill);

  a_match_entry :
  assert property (@(posedge clk) !rst_n || !retiring || entry_matches[u_framing.skip_q]);

  a_older_unmatched :
  assert property (@(posedge clk) !rst_n || !retiring || (entry_matches & older_mask) == '0);

  a_token_entry :
  assert property (@(posedge clk) !rst_n || !token_valid_q ||
      desc_entry[token_ahead_q[AgeWidth-1:0]] == token_desc_q);

  // Descriptor FIFO keeps order and loses nothing
  a_fill_range :
  assert property (@(posedge clk) !rst_n || desc_fill <= FillWidth'(DESC_DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge clk) !rst_n || !desc_pop || desc_fill != '0);

  a_token_inside :
  assert property (@(posedge clk) !rst_n || !token_valid_q || token_ahead_q < desc_fill);

  a_token_data :
  assert property (@(posedge clk) !rst_n || !token_pop || desc_head == token_desc_q);

  // Pops only while a matched symbol retires its descriptors
  a_pop_in_retire :
  assert property (@(posedge clk) !rst_n || !desc_pop ||
      (u_framing.state_q == FrameRetire && sym_found_q));

  // The first age descriptors are skipped, none of them a match, and the
  // next one is the match, retired once
  a_pop_count :
  assert property (@(posedge clk) !rst_n || !desc_pop || retired_q <= FillWidth'(sym_age_q));

  a_skipped_unmatched :
  assert property (@(posedge clk) !rst_n || !desc_pop || retired_q == FillWidth'(sym_age_q) ||
      !head_matches);

  a_retired_matches :
  assert property (@(posedge clk) !rst_n || !desc_pop || retired_q != FillWidth'(sym_age_q) ||
      head_matches);

  a_skip_event :
  assert property (@(posedge clk) !rst_n || !desc_pop ||
      (retired_q != FillWidth'(sym_age_q)) == (u_framing.skip_q != '0));

endmodule
