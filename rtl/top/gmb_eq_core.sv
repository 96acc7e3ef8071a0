// Gambrel-EQ core: both builds, wired by parameter
//
// The AFE stream is tagged once by the framer's timing stage, filtered by the
// TEQ, buffered and framed toward the FFT engine. Returned tones are equalized
// by the FEQ. The correlator gathers the TEQ training statistics from the
// tagged input, and the eigen-solver turns them into taps that it commits into
// a TEQ bank. The pilot tracker follows the kept TEQ output to steer the VCXO,
// slips and rotor slopes. Control holds the registers, tables and interrupts.

module gmb_eq_core
  import gmb_pkg::*;
  import gmb_slv_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned LOG2N_MAX = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned TEQ_MULTS = 8,
    parameter int unsigned COR_LANES = 8,
    parameter int unsigned DESC_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // AFE samples
    input  logic                                        s_afe_tvalid,
    output logic                                        s_afe_tready,
    input  logic [SamplesPerBeatMax*AfeSampleWidth-1:0] s_afe_tdata,
    input  logic [                       LineWidth-1:0] s_afe_tid,

    // To the FFT engine
    output logic                              m_fft_tvalid,
    input  logic                              m_fft_tready,
    output logic [         2*TeqOutWidth-1:0] m_fft_tdata,
    output logic [             LineWidth-1:0] m_fft_tid,
    output logic [SymTagWidth+Log2nWidth-1:0] m_fft_tuser,
    output logic                              m_fft_tlast,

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

    // VCXO
    output logic [NUM_LINES-1:0][VcxoWidth-1:0] vcxo_word,
    output logic [NUM_LINES-1:0]                vcxo_update,

    output logic irq
);

  logic                                                             rst_sync_n;

  // Input FIFO to timing stage
  logic                                                             afe_tim_valid;
  logic                                                             tim_afe_ready;
  logic                 [        LineWidth-1:0]                     afe_tim_line;
  logic                 [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] afe_tim_sample;
  logic                                                             afe_ctl_overrun;

  // Timing stage to TEQ
  logic                                                             tim_teq_valid;
  logic                                                             teq_tim_ready;
  gmb_in_beat_t                                                     tim_teq_beat;
  gmb_frm_status_t      [        NUM_LINES-1:0]                     tim_ctl_status;
  gmb_frm_event_t       [        NUM_LINES-1:0]                     tim_ctl_event;

  // TEQ to buffer
  logic                                                             teq_buf_valid;
  gmb_teq_beat_t                                                    teq_buf_beat;
  logic                 [        NUM_LINES-1:0]                     teq_ctl_bank_done;
  logic                 [        NUM_LINES-1:0]                     teq_ctl_line_busy;

  // Buffer to FEQ and control
  logic                                                             buf_feq_desc_valid;
  gmb_desc_t                                                        buf_feq_desc;
  logic                                                             feq_buf_desc_ready;
  logic                                                             buf_ctl_commit_valid;
  logic                 [        LineWidth-1:0]                     buf_ctl_commit_line;
  gmb_sym_tag_t                                                     buf_ctl_commit_tag;
  gmb_frm_event_t       [        NUM_LINES-1:0]                     buf_ctl_event;
  logic                 [        NUM_LINES-1:0]                     buf_ctl_ref_pending;
  logic                 [        NUM_LINES-1:0][      SeqWidth-1:0] buf_ctl_ref_count;

  // Timing records
  logic                                                             rec_feq_valid;
  gmb_timing_rec_t                                                  rec_feq_rec;

  // FEQ status
  gmb_feq_event_t                                                   feq_ctl_event;
  logic                 [        NUM_LINES-1:0]                     feq_ctl_load_swapped;
  logic                 [        NUM_LINES-1:0]                     feq_ctl_load_bank;
  logic                 [        NUM_LINES-1:0]                     feq_ctl_load_armed;
  gmb_feq_line_cfg_t    [        NUM_LINES-1:0]                     ctl_feq_cfg;
  gmb_feq_line_cmd_t    [        NUM_LINES-1:0]                     ctl_feq_cmd;
  gmb_feq_line_status_t [        NUM_LINES-1:0]                     feq_ctl_status;
  gmb_feq_line_event_t  [        NUM_LINES-1:0]                     feq_ctl_line_event;

  // Correlator
  gmb_cor_cfg_t         [        NUM_LINES-1:0]                     ctl_cor_cfg;
  logic                 [        NUM_LINES-1:0]                     ctl_cor_start;
  logic                 [        NUM_LINES-1:0]                     cor_ctl_busy;
  logic                 [        NUM_LINES-1:0]                     cor_ctl_done;
  logic                 [        NUM_LINES-1:0]                     cor_ctl_saturated;
  logic                                                             cor_ref_rd_valid;
  logic                 [        LineWidth-1:0]                     cor_ref_rd_line;
  logic                 [        LOG2N_MAX-2:0]                     cor_ref_rd_word;
  logic                 [                 31:0]                     ref_cor_rd_data;
  logic                                                             slv_cor_rd_valid;
  logic                 [        LineWidth-1:0]                     slv_cor_rd_line;
  logic                 [ CorWordAddrWidth-1:0]                     slv_cor_rd_addr;
  logic                 [     CorWordWidth-1:0]                     cor_slv_rd_data;

  // Eigen-solver
  logic                                                             ctl_slv_job_valid;
  logic                                                             slv_ctl_job_ready;
  gmb_slv_job_t                                                     ctl_slv_job;
  logic                                                             slv_ctl_job_refused;
  logic                 [         LinesMax-1:0]                     ctl_slv_abort;
  logic                                                             slv_ctl_done;
  gmb_slv_result_t                                                  slv_ctl_result;
  logic                                                             slv_teq_tap_valid;
  logic                 [        LineWidth-1:0]                     slv_teq_tap_line;
  logic                 [      TeqTapWidth-1:0]                     slv_teq_tap_index;
  logic                 [     TeqCoefWidth-1:0]                     slv_teq_tap_value;
  logic                                                             slv_teq_commit;
  logic                 [        LineWidth-1:0]                     slv_teq_commit_line;
  logic                 [         GenWidth-1:0]                     slv_teq_commit_gen;
  logic                                                             ctl_cor_tbl_valid;
  logic                                                             cor_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     cor_ctl_tbl_rsp;

  // Pilot tracker
  gmb_teq_beat_t                                                    teq_trk_beat;
  logic                                                             ctl_trk_tbl_valid;
  logic                                                             trk_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     trk_ctl_tbl_rsp;
  logic                 [        NUM_LINES-1:0]                     trk_ctl_slip;
  logic                 [        NUM_LINES-1:0]                     trk_ctl_stuff;
  logic                 [        NUM_LINES-1:0][    SlopeWidth-1:0] trk_ctl_slope;
  logic                 [        NUM_LINES-1:0][     VcxoWidth-1:0] trk_ctl_vcxo_word;
  logic                 [        NUM_LINES-1:0]                     trk_ctl_vcxo_update;
  logic                 [        NUM_LINES-1:0]                     trk_ctl_lock;
  logic                 [        NUM_LINES-1:0][      SeqWidth-1:0] trk_ctl_lock_seq;
  logic                 [        NUM_LINES-1:0]                     trk_ctl_lock_lost;

  // Registers
  gmb_line_cfg_t        [        NUM_LINES-1:0]                     ctl_line_cfg;
  gmb_line_cmd_t        [        NUM_LINES-1:0]                     ctl_line_cmd;

  // Table windows
  gmb_tbl_req_t                                                     ctl_tbl_req;
  logic                                                             ctl_teq_tbl_valid;
  logic                                                             teq_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     teq_ctl_tbl_rsp;
  logic                                                             ctl_ref_tbl_valid;
  logic                                                             ref_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     ref_ctl_tbl_rsp;
  logic                                                             ctl_fcoef_tbl_valid;
  logic                                                             fcoef_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     fcoef_ctl_tbl_rsp;
  logic                                                             ctl_fload_tbl_valid;
  logic                                                             fload_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     fload_ctl_tbl_rsp;
  logic                                                             ctl_fgain_tbl_valid;
  logic                                                             fgain_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     fgain_ctl_tbl_rsp;
  logic                                                             ctl_facc_tbl_valid;
  logic                                                             facc_ctl_tbl_ack;
  gmb_tbl_rsp_t                                                     facc_ctl_tbl_rsp;

  gmb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  gmb_afe_fifo #(
      .NUM_LINES       (NUM_LINES),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_afe_fifo (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .s_afe_tvalid   (s_afe_tvalid),
      .s_afe_tready   (s_afe_tready),
      .s_afe_tdata    (s_afe_tdata),
      .s_afe_tid      (s_afe_tid),
      .afe_tim_valid  (afe_tim_valid),
      .tim_afe_ready  (tim_afe_ready),
      .afe_tim_line   (afe_tim_line),
      .afe_tim_sample (afe_tim_sample),
      .afe_ctl_overrun(afe_ctl_overrun)
  );

  gmb_frm_timing #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_frm_timing (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .afe_tim_valid (afe_tim_valid),
      .tim_afe_ready (tim_afe_ready),
      .afe_tim_line  (afe_tim_line),
      .afe_tim_sample(afe_tim_sample),
      .ctl_line_cfg  (ctl_line_cfg),
      .ctl_line_cmd  (ctl_line_cmd),
      .tim_teq_valid (tim_teq_valid),
      .teq_tim_ready (teq_tim_ready),
      .tim_teq_beat  (tim_teq_beat),
      .tim_ctl_status(tim_ctl_status),
      .tim_ctl_event (tim_ctl_event)
  );

  gmb_teq #(
      .NUM_LINES       (NUM_LINES),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
      .MULTS           (TEQ_MULTS)
  ) u_teq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .tim_teq_valid      (tim_teq_valid),
      .teq_tim_ready      (teq_tim_ready),
      .tim_teq_beat       (tim_teq_beat),
      .ctl_line_cfg       (ctl_line_cfg),
      .ctl_line_cmd       (ctl_line_cmd),
      .tim_ctl_status     (tim_ctl_status),
      .teq_buf_valid      (teq_buf_valid),
      .teq_buf_beat       (teq_buf_beat),
      .teq_ctl_bank_done  (teq_ctl_bank_done),
      .teq_ctl_line_busy  (teq_ctl_line_busy),
      .ctl_teq_tbl_valid  (ctl_teq_tbl_valid),
      .ctl_tbl_req        (ctl_tbl_req),
      .teq_ctl_tbl_ack    (teq_ctl_tbl_ack),
      .teq_ctl_tbl_rsp    (teq_ctl_tbl_rsp),
      .slv_teq_tap_valid  (slv_teq_tap_valid),
      .slv_teq_tap_line   (slv_teq_tap_line),
      .slv_teq_tap_index  (slv_teq_tap_index),
      .slv_teq_tap_value  (slv_teq_tap_value),
      .slv_teq_commit     (slv_teq_commit),
      .slv_teq_commit_line(slv_teq_commit_line),
      .slv_teq_commit_gen (slv_teq_commit_gen)
  );

  gmb_frm_buffer #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_frm_buffer (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .teq_buf_valid       (teq_buf_valid),
      .teq_buf_beat        (teq_buf_beat),
      .ctl_line_cfg        (ctl_line_cfg),
      .ctl_line_cmd        (ctl_line_cmd),
      .tim_ctl_status      (tim_ctl_status),
      .m_fft_tvalid        (m_fft_tvalid),
      .m_fft_tready        (m_fft_tready),
      .m_fft_tdata         (m_fft_tdata),
      .m_fft_tid           (m_fft_tid),
      .m_fft_tuser         (m_fft_tuser),
      .m_fft_tlast         (m_fft_tlast),
      .buf_feq_desc_valid  (buf_feq_desc_valid),
      .buf_feq_desc        (buf_feq_desc),
      .feq_buf_desc_ready  (feq_buf_desc_ready),
      .buf_ctl_commit_valid(buf_ctl_commit_valid),
      .buf_ctl_commit_line (buf_ctl_commit_line),
      .buf_ctl_commit_tag  (buf_ctl_commit_tag),
      .buf_ctl_event       (buf_ctl_event),
      .buf_ctl_ref_pending (buf_ctl_ref_pending),
      .buf_ctl_ref_count   (buf_ctl_ref_count),
      .ctl_ref_tbl_valid   (ctl_ref_tbl_valid),
      .ctl_tbl_req         (ctl_tbl_req),
      .ref_ctl_tbl_ack     (ref_ctl_tbl_ack),
      .ref_ctl_tbl_rsp     (ref_ctl_tbl_rsp),
      .cor_ref_rd_valid    (cor_ref_rd_valid),
      .cor_ref_rd_line     (cor_ref_rd_line),
      .cor_ref_rd_word     (cor_ref_rd_word),
      .ref_cor_rd_data     (ref_cor_rd_data)
  );

  gmb_cor #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
      .LANES           (COR_LANES)
  ) u_cor (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tim_teq_valid    (tim_teq_valid),
      .tim_teq_beat     (tim_teq_beat),
      .ctl_line_cmd     (ctl_line_cmd),
      .ctl_cor_cfg      (ctl_cor_cfg),
      .ctl_cor_start    (ctl_cor_start),
      .cor_ctl_busy     (cor_ctl_busy),
      .cor_ctl_done     (cor_ctl_done),
      .cor_ctl_saturated(cor_ctl_saturated),
      .cor_ref_rd_valid (cor_ref_rd_valid),
      .cor_ref_rd_line  (cor_ref_rd_line),
      .cor_ref_rd_word  (cor_ref_rd_word),
      .ref_cor_rd_data  (ref_cor_rd_data),
      .slv_cor_rd_valid (slv_cor_rd_valid),
      .slv_cor_rd_line  (slv_cor_rd_line),
      .slv_cor_rd_addr  (slv_cor_rd_addr),
      .cor_slv_rd_data  (cor_slv_rd_data),
      .ctl_cor_tbl_valid(ctl_cor_tbl_valid),
      .ctl_tbl_req      (ctl_tbl_req),
      .cor_ctl_tbl_ack  (cor_ctl_tbl_ack),
      .cor_ctl_tbl_rsp  (cor_ctl_tbl_rsp)
  );

  // Tracker input
  // Only lines that track show kept samples to the tracker. Its Goertzel queue
  // is shared by all lines and drops beats when full, so a burst above the
  // contracted rate on a line that does not track would otherwise cost the
  // tracking lines their symbols.
  always_comb begin
    teq_trk_beat = teq_buf_beat;
    for (int slot = 0; slot < SamplesPerBeatMax; slot++) begin
      logic slot_tracked;
      slot_tracked = 1'b0;
      for (int line = 0; line < NUM_LINES; line++) begin
        if ((teq_buf_beat.tag[slot].line == LineWidth'(line)) && ctl_line_cfg[line].enable &&
            ctl_line_cfg[line].track) begin
          slot_tracked = 1'b1;
        end
      end
      if (!slot_tracked) begin
        teq_trk_beat.tag[slot].keep       = 1'b0;
        teq_trk_beat.tag[slot].first_kept = 1'b0;
        teq_trk_beat.tag[slot].last_kept  = 1'b0;
      end
    end
  end

  gmb_trk #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_trk (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .teq_buf_valid      (teq_buf_valid),
      .teq_buf_beat       (teq_trk_beat),
      .ctl_line_cfg       (ctl_line_cfg),
      .tim_ctl_status     (tim_ctl_status),
      .ctl_trk_tbl_valid  (ctl_trk_tbl_valid),
      .ctl_tbl_req        (ctl_tbl_req),
      .trk_ctl_tbl_ack    (trk_ctl_tbl_ack),
      .trk_ctl_tbl_rsp    (trk_ctl_tbl_rsp),
      .trk_ctl_slip       (trk_ctl_slip),
      .trk_ctl_stuff      (trk_ctl_stuff),
      .trk_ctl_slope      (trk_ctl_slope),
      .trk_ctl_vcxo_word  (trk_ctl_vcxo_word),
      .trk_ctl_vcxo_update(trk_ctl_vcxo_update),
      .trk_ctl_lock       (trk_ctl_lock),
      .trk_ctl_lock_seq   (trk_ctl_lock_seq),
      .trk_ctl_lock_lost  (trk_ctl_lock_lost)
  );

  // A soft reset aborts the line's solver job
  always_comb begin
    ctl_slv_abort = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      ctl_slv_abort[line] = ctl_line_cmd[line].soft_reset;
    end
  end

  gmb_slv #(
      .NUM_LINES(NUM_LINES)
  ) u_slv (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_slv_job_valid  (ctl_slv_job_valid),
      .slv_ctl_job_ready  (slv_ctl_job_ready),
      .ctl_slv_job        (ctl_slv_job),
      .slv_ctl_job_refused(slv_ctl_job_refused),
      .ctl_slv_abort      (ctl_slv_abort),
      .slv_cor_rd_valid   (slv_cor_rd_valid),
      .slv_cor_rd_line    (slv_cor_rd_line),
      .slv_cor_rd_addr    (slv_cor_rd_addr),
      .cor_slv_rd_data    (cor_slv_rd_data),
      .slv_teq_tap_valid  (slv_teq_tap_valid),
      .slv_teq_tap_line   (slv_teq_tap_line),
      .slv_teq_tap_index  (slv_teq_tap_index),
      .slv_teq_tap_value  (slv_teq_tap_value),
      .slv_teq_commit     (slv_teq_commit),
      .slv_teq_commit_line(slv_teq_commit_line),
      .slv_teq_commit_gen (slv_teq_commit_gen),
      .slv_ctl_done       (slv_ctl_done),
      .slv_ctl_result     (slv_ctl_result)
  );

  gmb_feq #(
      .NUM_LINES (NUM_LINES),
      .LOG2N_MAX (LOG2N_MAX),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_feq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .buf_feq_desc_valid  (buf_feq_desc_valid),
      .buf_feq_desc        (buf_feq_desc),
      .feq_buf_desc_ready  (feq_buf_desc_ready),
      .s_fft_tvalid        (s_fft_tvalid),
      .s_fft_tready        (s_fft_tready),
      .s_fft_tdata         (s_fft_tdata),
      .s_fft_tid           (s_fft_tid),
      .s_fft_tuser         (s_fft_tuser),
      .s_fft_tlast         (s_fft_tlast),
      .m_dmp_tvalid        (m_dmp_tvalid),
      .m_dmp_tready        (m_dmp_tready),
      .m_dmp_tdata         (m_dmp_tdata),
      .m_dmp_tid           (m_dmp_tid),
      .m_dmp_tuser         (m_dmp_tuser),
      .m_dmp_tlast         (m_dmp_tlast),
      .rec_feq_valid       (rec_feq_valid),
      .rec_feq_rec         (rec_feq_rec),
      .ctl_line_cfg        (ctl_line_cfg),
      .ctl_line_cmd        (ctl_line_cmd),
      .tim_ctl_status      (tim_ctl_status),
      .feq_ctl_event       (feq_ctl_event),
      .feq_ctl_load_swapped(feq_ctl_load_swapped),
      .feq_ctl_load_bank   (feq_ctl_load_bank),
      .feq_ctl_load_armed  (feq_ctl_load_armed),
      .ctl_feq_cfg         (ctl_feq_cfg),
      .ctl_feq_cmd         (ctl_feq_cmd),
      .feq_ctl_status      (feq_ctl_status),
      .feq_ctl_line_event  (feq_ctl_line_event),
      .ctl_tbl_req         (ctl_tbl_req),
      .ctl_fcoef_tbl_valid (ctl_fcoef_tbl_valid),
      .fcoef_ctl_tbl_ack   (fcoef_ctl_tbl_ack),
      .fcoef_ctl_tbl_rsp   (fcoef_ctl_tbl_rsp),
      .ctl_fload_tbl_valid (ctl_fload_tbl_valid),
      .fload_ctl_tbl_ack   (fload_ctl_tbl_ack),
      .fload_ctl_tbl_rsp   (fload_ctl_tbl_rsp),
      .ctl_fgain_tbl_valid (ctl_fgain_tbl_valid),
      .fgain_ctl_tbl_ack   (fgain_ctl_tbl_ack),
      .fgain_ctl_tbl_rsp   (fgain_ctl_tbl_rsp),
      .ctl_facc_tbl_valid  (ctl_facc_tbl_valid),
      .facc_ctl_tbl_ack    (facc_ctl_tbl_ack),
      .facc_ctl_tbl_rsp    (facc_ctl_tbl_rsp)
  );

  gmb_ctl #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_ctl (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .ctl_line_cfg        (ctl_line_cfg),
      .ctl_line_cmd        (ctl_line_cmd),
      .tim_ctl_status      (tim_ctl_status),
      .tim_ctl_event       (tim_ctl_event),
      .teq_ctl_bank_done   (teq_ctl_bank_done),
      .teq_ctl_line_busy   (teq_ctl_line_busy),
      .buf_ctl_event       (buf_ctl_event),
      .buf_ctl_ref_pending (buf_ctl_ref_pending),
      .buf_ctl_ref_count   (buf_ctl_ref_count),
      .buf_ctl_commit_valid(buf_ctl_commit_valid),
      .buf_ctl_commit_line (buf_ctl_commit_line),
      .buf_ctl_commit_tag  (buf_ctl_commit_tag),
      .rec_feq_valid       (rec_feq_valid),
      .rec_feq_rec         (rec_feq_rec),
      .feq_ctl_event       (feq_ctl_event),
      .feq_ctl_load_swapped(feq_ctl_load_swapped),
      .feq_ctl_load_bank   (feq_ctl_load_bank),
      .feq_ctl_load_armed  (feq_ctl_load_armed),
      .ctl_feq_cfg         (ctl_feq_cfg),
      .ctl_feq_cmd         (ctl_feq_cmd),
      .feq_ctl_status      (feq_ctl_status),
      .feq_ctl_line_event  (feq_ctl_line_event),
      .afe_ctl_overrun     (afe_ctl_overrun),
      .ctl_cor_cfg         (ctl_cor_cfg),
      .ctl_cor_start       (ctl_cor_start),
      .cor_ctl_busy        (cor_ctl_busy),
      .cor_ctl_done        (cor_ctl_done),
      .cor_ctl_saturated   (cor_ctl_saturated),
      .ctl_slv_job_valid   (ctl_slv_job_valid),
      .slv_ctl_job_ready   (slv_ctl_job_ready),
      .ctl_slv_job         (ctl_slv_job),
      .slv_ctl_job_refused (slv_ctl_job_refused),
      .slv_ctl_done        (slv_ctl_done),
      .slv_ctl_result      (slv_ctl_result),
      .ctl_tbl_req         (ctl_tbl_req),
      .ctl_teq_tbl_valid   (ctl_teq_tbl_valid),
      .teq_ctl_tbl_ack     (teq_ctl_tbl_ack),
      .teq_ctl_tbl_rsp     (teq_ctl_tbl_rsp),
      .ctl_ref_tbl_valid   (ctl_ref_tbl_valid),
      .ref_ctl_tbl_ack     (ref_ctl_tbl_ack),
      .ref_ctl_tbl_rsp     (ref_ctl_tbl_rsp),
      .ctl_fcoef_tbl_valid (ctl_fcoef_tbl_valid),
      .fcoef_ctl_tbl_ack   (fcoef_ctl_tbl_ack),
      .fcoef_ctl_tbl_rsp   (fcoef_ctl_tbl_rsp),
      .ctl_fload_tbl_valid (ctl_fload_tbl_valid),
      .fload_ctl_tbl_ack   (fload_ctl_tbl_ack),
      .fload_ctl_tbl_rsp   (fload_ctl_tbl_rsp),
      .ctl_fgain_tbl_valid (ctl_fgain_tbl_valid),
      .fgain_ctl_tbl_ack   (fgain_ctl_tbl_ack),
      .fgain_ctl_tbl_rsp   (fgain_ctl_tbl_rsp),
      .ctl_facc_tbl_valid  (ctl_facc_tbl_valid),
      .facc_ctl_tbl_ack    (facc_ctl_tbl_ack),
      .facc_ctl_tbl_rsp    (facc_ctl_tbl_rsp),
      .ctl_cor_tbl_valid   (ctl_cor_tbl_valid),
      .cor_ctl_tbl_ack     (cor_ctl_tbl_ack),
      .cor_ctl_tbl_rsp     (cor_ctl_tbl_rsp),
      .ctl_trk_tbl_valid   (ctl_trk_tbl_valid),
      .trk_ctl_tbl_ack     (trk_ctl_tbl_ack),
      .trk_ctl_tbl_rsp     (trk_ctl_tbl_rsp),
      .trk_ctl_slip        (trk_ctl_slip),
      .trk_ctl_stuff       (trk_ctl_stuff),
      .trk_ctl_slope       (trk_ctl_slope),
      .trk_ctl_vcxo_word   (trk_ctl_vcxo_word),
      .trk_ctl_vcxo_update (trk_ctl_vcxo_update),
      .trk_ctl_lock        (trk_ctl_lock),
      .trk_ctl_lock_seq    (trk_ctl_lock_seq),
      .trk_ctl_lock_lost   (trk_ctl_lock_lost),
      .vcxo_word           (vcxo_word),
      .vcxo_update         (vcxo_update),
      .irq                 (irq)
  );

endmodule
