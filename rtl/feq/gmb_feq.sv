// Frequency-domain equalizer
//
// Returned symbols are matched to their descriptors and timing records by the
// framing logic, which starts at most one tone every two cycles. Each tone
// reads its coefficient and loading in the first cycle of its slot and runs
// through a fixed 22-stage pipeline into an output FIFO. A tone starts only
// when the FIFO has room for it and for every tone still in the pipeline, so
// demapper backpressure stops the FFT stream instead of the pipeline. LMS,
// error power and training write their results back at stage 35.

module gmb_feq
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter int unsigned NUM_LINES  = 1,
    parameter int unsigned LOG2N_MAX  = 14,
    parameter int unsigned DESC_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Descriptors from the buffer
    input  logic      buf_feq_desc_valid,
    input  gmb_desc_t buf_feq_desc,
    output logic      feq_buf_desc_ready,

    // From the FFT engine
    input  logic                   s_fft_tvalid,
    output logic                   s_fft_tready,
    input  logic [2*ToneWidth-1:0] s_fft_tdata,
    input  logic [  LineWidth-1:0] s_fft_tid,
    input  logic [SymTagWidth-1:0] s_fft_tuser,
    input  logic                   s_fft_tlast,

    // To the demapper
    output logic                              m_dmp_tvalid,
    input  logic                              m_dmp_tready,
    output logic [  2*EqWidth+2*ErrWidth-1:0] m_dmp_tdata,
    output logic [             LineWidth-1:0] m_dmp_tid,
    output logic [ToneIndexWidth+BitsWidth:0] m_dmp_tuser,
    output logic                              m_dmp_tlast,

    // Timing records
    input logic            rec_feq_valid,
    input gmb_timing_rec_t rec_feq_rec,

    input gmb_line_cfg_t   [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    output gmb_feq_event_t                 feq_ctl_event,
    output logic           [NUM_LINES-1:0] feq_ctl_load_swapped,
    output logic           [NUM_LINES-1:0] feq_ctl_load_bank,
    output logic           [NUM_LINES-1:0] feq_ctl_load_armed,

    // Adaptation and training
    input  gmb_feq_line_cfg_t    [NUM_LINES-1:0] ctl_feq_cfg,
    input  gmb_feq_line_cmd_t    [NUM_LINES-1:0] ctl_feq_cmd,
    output gmb_feq_line_status_t [NUM_LINES-1:0] feq_ctl_status,
    output gmb_feq_line_event_t  [NUM_LINES-1:0] feq_ctl_line_event,

    // Table windows
    input  gmb_tbl_req_t ctl_tbl_req,
    input  logic         ctl_fcoef_tbl_valid,
    output logic         fcoef_ctl_tbl_ack,
    output gmb_tbl_rsp_t fcoef_ctl_tbl_rsp,
    input  logic         ctl_fload_tbl_valid,
    output logic         fload_ctl_tbl_ack,
    output gmb_tbl_rsp_t fload_ctl_tbl_rsp,
    input  logic         ctl_fgain_tbl_valid,
    output logic         fgain_ctl_tbl_ack,
    output gmb_tbl_rsp_t fgain_ctl_tbl_rsp,
    input  logic         ctl_facc_tbl_valid,
    output logic         facc_ctl_tbl_ack,
    output gmb_tbl_rsp_t facc_ctl_tbl_rsp
);

  localparam int unsigned AgeWidth = $clog2(DESC_DEPTH);
  localparam int unsigned DescFillWidth = $clog2(DESC_DEPTH + 1);
  // The pipeline holds at most 12 tones at one every two cycles over its 23
  // cycles, and a few more entries keep the stream at full rate while the
  // demapper takes every beat.
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutFillWidth = $clog2(OutDepth + 1);
  localparam logic [OutFillWidth-1:0] OutFull = OutFillWidth'(OutDepth);

  logic                                tone_slot_q;
  logic                                tbl_slot_claim;
  logic                                out_room;
  logic           [  OutFillWidth-1:0] out_used_q;

  logic                                desc_match_found;
  logic           [      AgeWidth-1:0] desc_match_age;
  gmb_desc_t                           desc_head;
  logic                                desc_pop;
  logic           [ DescFillWidth-1:0] desc_fill;

  logic           [     NUM_LINES-1:0] rec_flush;
  logic           [     NUM_LINES-1:0] rec_overflow;
  logic           [     LineWidth-1:0] rec_line;
  logic                                rec_head_valid;
  gmb_feq_rec_t                        rec_head;
  logic                                rec_pop;

  logic                                tone_valid;
  logic                                reference_valid;
  logic                                tone_read;
  gmb_feq_tone_t                       tone;
  logic                                tone_bank;
  gmb_feq_coef_t                       tbl_coef;
  gmb_feq_acc_t                        tbl_acc;
  logic           [ LoadWordWidth-1:0] tbl_load_word;
  logic           [     LineWidth-1:0] gain_line;
  logic           [     BitsWidth-1:0] gain_bits;
  logic           [  FeqGainWidth-1:0] gain_value;

  logic                                beat_valid;
  gmb_feq_beat_t                       beat;
  logic           [ DecisionWidth-1:0] beat_d_re;
  logic           [ DecisionWidth-1:0] beat_d_im;

  logic                                sym_start;
  logic           [     LineWidth-1:0] sym_line;
  logic                                sym_reference;
  logic           [    EpochWidth-1:0] sym_epoch;
  gmb_feq_flags_t                      sym_flags;
  logic                                sym_active;
  logic                                active_coef_writes;
  logic                                tone_coef_writes;
  logic           [     NUM_LINES-1:0] line_writes_pending;
  logic           [     NUM_LINES-1:0] line_wants_reference;
  logic           [     NUM_LINES-1:0] line_acc_sums;
  logic           [     NUM_LINES-1:0] line_coef_busy;

  logic                                write_coef;
  logic                                write_acc;
  logic           [     LineWidth-1:0] write_line;
  logic           [ToneIndexWidth-1:0] write_index;
  gmb_feq_coef_t                       write_coef_data;
  gmb_feq_acc_t                        write_acc_data;
  logic                                done_valid;
  gmb_feq_done_t                       done;
  logic                                out_in_ready;
  logic           [     BeatWidth-1:0] out_data;
  gmb_feq_beat_t                       out_beat;
  logic           [  OutFillWidth-1:0] out_fill;
  logic                                unused_inputs;

  // Tone slots
  // The first cycle of every two is the read slot. Tones start only there,
  // and the other cycle of each RAM stays free for coefficient write-back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_slot_q <= 1'b1;
    end else begin
      tone_slot_q <= !tone_slot_q;
    end
  end

  // Descriptors and records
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

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_flush
    assign rec_flush[line] = ctl_line_cmd[line].soft_reset;
  end

  gmb_feq_records #(
      .NUM_LINES (NUM_LINES),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_feq_valid (rec_feq_valid),
      .rec_feq_rec   (rec_feq_rec),
      .rec_flush     (rec_flush),
      .rec_line      (rec_line),
      .rec_head_valid(rec_head_valid),
      .rec_head      (rec_head),
      .rec_pop       (rec_pop),
      .rec_overflow  (rec_overflow)
  );

  // Framing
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
      .tone_slot           (tone_slot_q),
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

  // Line state
  assign tone_coef_writes = tone.flags.adapt || tone.flags.train_calc;

  gmb_feq_lines #(
      .NUM_LINES(NUM_LINES)
  ) u_lines (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_line_cfg        (ctl_line_cfg),
      .ctl_line_cmd        (ctl_line_cmd),
      .ctl_feq_cfg         (ctl_feq_cfg),
      .ctl_feq_cmd         (ctl_feq_cmd),
      .sym_start           (sym_start),
      .sym_line            (sym_line),
      .sym_reference       (sym_reference),
      .sym_epoch           (sym_epoch),
      .sym_flags           (sym_flags),
      .sym_active          (sym_active),
      .active_coef_writes  (active_coef_writes),
      .tone_issue          (tone_read),
      .tone_line           (tone.line),
      .tone_writes         (tone.flags.writes),
      .tone_coef_writes    (tone_coef_writes),
      .done_valid          (done_valid),
      .done                (done),
      .line_writes_pending (line_writes_pending),
      .line_wants_reference(line_wants_reference),
      .line_acc_sums       (line_acc_sums),
      .feq_ctl_status      (feq_ctl_status),
      .feq_ctl_line_event  (feq_ctl_line_event)
  );

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_coef_busy
    assign line_coef_busy[line] = feq_ctl_status[line].coef_busy;
  end

  // Tables
  assign tone_read = tone_valid || reference_valid;

  gmb_feq_tables #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_tables (
      .clk                (clk),
      .rst_n              (rst_n),
      .tone_slot          (tone_slot_q),
      .tbl_slot_claim     (tbl_slot_claim),
      .tone_read          (tone_read),
      .tone_line          (tone.line),
      .tone_index         (tone.index),
      .tone_bank          (tone_bank),
      .tbl_coef           (tbl_coef),
      .tbl_acc            (tbl_acc),
      .tbl_load_word      (tbl_load_word),
      .write_coef         (write_coef),
      .write_acc          (write_acc),
      .write_line         (write_line),
      .write_index        (write_index),
      .write_coef_data    (write_coef_data),
      .write_acc_data     (write_acc_data),
      .line_acc_sums      (line_acc_sums),
      .gain_line          (gain_line),
      .gain_bits          (gain_bits),
      .gain_value         (gain_value),
      .ctl_tbl_req        (ctl_tbl_req),
      .ctl_fcoef_tbl_valid(ctl_fcoef_tbl_valid),
      .fcoef_ctl_tbl_ack  (fcoef_ctl_tbl_ack),
      .fcoef_ctl_tbl_rsp  (fcoef_ctl_tbl_rsp),
      .ctl_fload_tbl_valid(ctl_fload_tbl_valid),
      .fload_ctl_tbl_ack  (fload_ctl_tbl_ack),
      .fload_ctl_tbl_rsp  (fload_ctl_tbl_rsp),
      .ctl_fgain_tbl_valid(ctl_fgain_tbl_valid),
      .fgain_ctl_tbl_ack  (fgain_ctl_tbl_ack),
      .fgain_ctl_tbl_rsp  (fgain_ctl_tbl_rsp),
      .ctl_facc_tbl_valid (ctl_facc_tbl_valid),
      .facc_ctl_tbl_ack   (facc_ctl_tbl_ack),
      .facc_ctl_tbl_rsp   (facc_ctl_tbl_rsp)
  );

  // Per-tone pipeline
  gmb_feq_pipe u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .tone_valid   (tone_valid),
      .tone         (tone),
      .tbl_coef     (tbl_coef),
      .tbl_load_word(tbl_load_word),
      .gain_line    (gain_line),
      .gain_bits    (gain_bits),
      .gain_value   (gain_value),
      .beat_valid   (beat_valid),
      .beat         (beat),
      .beat_d_re    (beat_d_re),
      .beat_d_im    (beat_d_im)
  );

  // Adaptation, error power and training write-back
  gmb_feq_adapt #(
      .NUM_LINES(NUM_LINES)
  ) u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_feq_cfg    (ctl_feq_cfg),
      .tone_issue     (tone_read),
      .tone           (tone),
      .tbl_coef       (tbl_coef),
      .tbl_acc        (tbl_acc),
      .beat_valid     (beat_valid),
      .beat           (beat),
      .beat_d_re      (beat_d_re),
      .beat_d_im      (beat_d_im),
      .write_coef     (write_coef),
      .write_acc      (write_acc),
      .write_line     (write_line),
      .write_index    (write_index),
      .write_coef_data(write_coef_data),
      .write_acc_data (write_acc_data),
      .done_valid     (done_valid),
      .done           (done)
  );

  // Output FIFO and its room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_used_q <= '0;
    end else if (tone_valid != (m_dmp_tvalid && m_dmp_tready)) begin
      out_used_q <= tone_valid ? out_used_q + 1'b1 : out_used_q - 1'b1;
    end
  end

  assign out_room = (out_used_q != OutFull);

  gmb_fifo #(
      .WIDTH(BeatWidth),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (beat_valid),
      .in_ready (out_in_ready),
      .in_data  (beat),
      .out_valid(m_dmp_tvalid),
      .out_ready(m_dmp_tready),
      .out_data (out_data),
      .fill     (out_fill)
  );

  assign out_beat    = out_data;
  assign m_dmp_tdata = {out_beat.e_im, out_beat.e_re, out_beat.z_im, out_beat.z_re};
  assign m_dmp_tid   = out_beat.line;
  assign m_dmp_tuser = {out_beat.index, out_beat.error, out_beat.bits};
  assign m_dmp_tlast = m_dmp_tvalid && out_beat.last;

  // Most framer status and the FIFO fills are for the checker only.
  assign unused_inputs = ^{desc_fill, out_fill, out_in_ready, rec_overflow, line_coef_busy};

endmodule
