// Framer buffer between the TEQ and the FFT engine
//
// Kept TEQ samples are paired into 48-bit words and written to a circular
// region per line, and whole symbols are admitted, dropped and committed by
// their tags. The read side sends committed symbols, and reference symbols
// from the reference RAM, in commit order as FFT beats of two samples. The
// buffer RAM has one port, on which writes always win, and every input of it
// comes straight from a register here.

module gmb_frm_buffer
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    // TEQ output
    input logic          teq_buf_valid,
    input gmb_teq_beat_t teq_buf_beat,

    // Registers and framer status
    input gmb_line_cfg_t   [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    // To the FFT engine
    output logic                              m_fft_tvalid,
    input  logic                              m_fft_tready,
    output logic [         2*TeqOutWidth-1:0] m_fft_tdata,
    output logic [             LineWidth-1:0] m_fft_tid,
    output logic [SymTagWidth+Log2nWidth-1:0] m_fft_tuser,
    output logic                              m_fft_tlast,

    // Descriptors to the FEQ
    output logic      buf_feq_desc_valid,
    output gmb_desc_t buf_feq_desc,
    input  logic      feq_buf_desc_ready,

    // Control
    output logic                                         buf_ctl_commit_valid,
    output logic           [LineWidth-1:0]               buf_ctl_commit_line,
    output gmb_sym_tag_t                                 buf_ctl_commit_tag,
    output gmb_frm_event_t [NUM_LINES-1:0]               buf_ctl_event,
    output logic           [NUM_LINES-1:0]               buf_ctl_ref_pending,
    output logic           [NUM_LINES-1:0][SeqWidth-1:0] buf_ctl_ref_count,

    // Reference table window
    input  logic         ctl_ref_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         ref_ctl_tbl_ack,
    output gmb_tbl_rsp_t ref_ctl_tbl_rsp,

    // Correlator reads of the reference RAM
    input  logic                    cor_ref_rd_valid,
    input  logic [   LineWidth-1:0] cor_ref_rd_line,
    input  logic [   LOG2N_MAX-2:0] cor_ref_rd_word,
    output logic [RefWordWidth-1:0] ref_cor_rd_data
);

  // A line has at most four committed symbols to flush
  localparam int unsigned FlushOwedWidth = 3;

  localparam int unsigned BufDepth = NUM_LINES << LOG2N_MAX;
  localparam int unsigned BufAddrWidth = $clog2(BufDepth);
  localparam int unsigned RefAddrWidth = $clog2(NUM_LINES << (LOG2N_MAX - 1));

  logic             [   NUM_LINES-1:0] soft_reset;

  // Write side
  logic             [   NUM_LINES-1:0] wr_que_open;
  logic                                wr_que_busy;
  logic                                wr_que_commit_valid;
  gmb_desc_t                           wr_que_commit_desc;
  logic             [   NUM_LINES-1:0] que_wr_full;
  logic                                wr_ram_write_s1;
  logic             [BufAddrWidth-1:0] wr_ram_addr_s1;
  logic             [BufWordWidth-1:0] wr_ram_data_s1;
  logic             [   NUM_LINES-1:0] wr_ctl_drop;

  // Commit queue and read side
  logic                                que_rd_head_valid;
  gmb_desc_t                           que_rd_head;
  logic                                rd_que_pop;
  logic                                rd_que_start;
  gmb_buf_release_t                    rd_buf_sent;
  gmb_buf_release_t                    rd_buf_skipped;

  // RAM ports
  logic                                rd_ram_read_next;
  logic             [BufAddrWidth-1:0] rd_ram_addr_next;
  logic                                buf_ram_en_s2;
  logic                                buf_ram_we_s2;
  logic             [BufAddrWidth-1:0] buf_ram_addr_s2;
  logic             [BufWordWidth-1:0] buf_ram_wdata_s2;
  logic             [BufWordWidth-1:0] buf_ram_rdata;
  logic                                ref_rd_grant;
  logic                                rd_ref_read;
  logic             [RefAddrWidth-1:0] rd_ref_addr;
  logic             [RefWordWidth-1:0] ref_rd_data;

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_soft_reset
    assign soft_reset[l] = ctl_line_cmd[l].soft_reset;
  end

  gmb_frm_buffer_write #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .teq_buf_valid         (teq_buf_valid),
      .teq_buf_beat          (teq_buf_beat),
      .ctl_buf_soft_reset    (soft_reset),
      .que_wr_full           (que_wr_full),
      .wr_que_open           (wr_que_open),
      .wr_que_busy           (wr_que_busy),
      .wr_que_commit_valid   (wr_que_commit_valid),
      .wr_que_commit_desc    (wr_que_commit_desc),
      .rd_wr_sent            (rd_buf_sent),
      .rd_wr_skipped         (rd_buf_skipped),
      .wr_ram_write_s1       (wr_ram_write_s1),
      .wr_ram_addr_s1        (wr_ram_addr_s1),
      .wr_ram_data_s1        (wr_ram_data_s1),
      .wr_ctl_commit_valid_s2(buf_ctl_commit_valid),
      .wr_ctl_commit_line_s2 (buf_ctl_commit_line),
      .wr_ctl_commit_tag_s2  (buf_ctl_commit_tag),
      .wr_ctl_drop           (wr_ctl_drop)
  );

  gmb_frm_buffer_queue #(
      .NUM_LINES(NUM_LINES)
  ) u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_line_cmd       (ctl_line_cmd),
      .tim_ctl_status     (tim_ctl_status),
      .wr_que_open        (wr_que_open),
      .wr_que_busy        (wr_que_busy),
      .wr_que_commit_valid(wr_que_commit_valid),
      .wr_que_commit_desc (wr_que_commit_desc),
      .que_wr_full        (que_wr_full),
      .que_rd_head_valid  (que_rd_head_valid),
      .que_rd_head        (que_rd_head),
      .rd_que_pop         (rd_que_pop),
      .rd_que_start       (rd_que_start),
      .rd_que_sent        (rd_buf_sent),
      .que_ctl_ref_pending(buf_ctl_ref_pending),
      .que_ctl_ref_count  (buf_ctl_ref_count)
  );

  gmb_frm_buffer_read #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_buf_soft_reset(soft_reset),
      .tim_ctl_status    (tim_ctl_status),
      .que_rd_head_valid (que_rd_head_valid),
      .que_rd_head       (que_rd_head),
      .rd_que_pop        (rd_que_pop),
      .rd_que_start      (rd_que_start),
      .rd_buf_sent       (rd_buf_sent),
      .rd_buf_skipped    (rd_buf_skipped),
      .buf_feq_desc_valid(buf_feq_desc_valid),
      .buf_feq_desc      (buf_feq_desc),
      .feq_buf_desc_ready(feq_buf_desc_ready),
      .wr_ram_write_s1   (wr_ram_write_s1),
      .rd_ram_read_next  (rd_ram_read_next),
      .rd_ram_addr_next  (rd_ram_addr_next),
      .ram_rd_data       (buf_ram_rdata),
      .ref_rd_grant      (ref_rd_grant),
      .rd_ref_read       (rd_ref_read),
      .rd_ref_addr       (rd_ref_addr),
      .ref_rd_data       (ref_rd_data),
      .m_fft_tvalid      (m_fft_tvalid),
      .m_fft_tready      (m_fft_tready),
      .m_fft_tdata       (m_fft_tdata),
      .m_fft_tid         (m_fft_tid),
      .m_fft_tuser       (m_fft_tuser),
      .m_fft_tlast       (m_fft_tlast)
  );

  gmb_frm_buffer_ref #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_ref_tbl_valid(ctl_ref_tbl_valid),
      .ctl_tbl_req      (ctl_tbl_req),
      .ref_ctl_tbl_ack  (ref_ctl_tbl_ack),
      .ref_ctl_tbl_rsp  (ref_ctl_tbl_rsp),
      .cor_ref_rd_valid (cor_ref_rd_valid),
      .cor_ref_rd_line  (cor_ref_rd_line),
      .cor_ref_rd_word  (cor_ref_rd_word),
      .ref_cor_rd_data  (ref_cor_rd_data),
      .ref_rd_grant     (ref_rd_grant),
      .rd_ref_read      (rd_ref_read),
      .rd_ref_addr      (rd_ref_addr),
      .ref_rd_data      (ref_rd_data)
  );

  // Buffer RAM port registers, writes first
  // The port mux sits in front of these registers because in the line card
  // every address bit fans out to 32 macros. The read side decides its read a
  // cycle ahead for this, so the RAM sees each access in the same cycle as
  // with a mux behind the write register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ram_en_s2 <= 1'b0;
      buf_ram_we_s2 <= 1'b0;
    end else begin
      buf_ram_en_s2 <= wr_ram_write_s1 || rd_ram_read_next;
      buf_ram_we_s2 <= wr_ram_write_s1;
    end
  end

  always_ff @(posedge clk) begin
    buf_ram_addr_s2 <= wr_ram_write_s1 ? wr_ram_addr_s1 : rd_ram_addr_next;
  end

  always_ff @(posedge clk) begin
    if (wr_ram_write_s1) begin
      buf_ram_wdata_s2 <= wr_ram_data_s1;
    end
  end

  gmb_ram_sp #(
      .DEPTH(BufDepth),
      .WIDTH(BufWordWidth)
  ) u_buffer_ram (
      .clk      (clk),
      .ram_en   (buf_ram_en_s2),
      .ram_we   (buf_ram_we_s2),
      .ram_addr (buf_ram_addr_s2),
      .ram_wdata(buf_ram_wdata_s2),
      .ram_rdata(buf_ram_rdata)
  );

  // Events
  // The timing stage drives the other event fields, so they stay zero here.
  // A data symbol flushed by a soft reset counts as dropped too. Its drop
  // waits in a small count while the write side reports one of its own in the
  // same cycle, so that no drop is lost in a collision.
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_event
    logic                      sent_here;
    logic                      flushed_here;
    logic [FlushOwedWidth-1:0] flush_owed_q;
    logic                      flush_owed;
    logic                      flush_drop;

    assign sent_here = rd_buf_sent.valid && (rd_buf_sent.line == LineWidth'(l));
    assign flushed_here = rd_buf_skipped.valid && !rd_buf_skipped.ref_sym &&
        (rd_buf_skipped.line == LineWidth'(l));
    assign flush_owed = (flush_owed_q != '0);
    assign flush_drop = !wr_ctl_drop[l] && (flushed_here || flush_owed);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_owed_q <= '0;
      end else if (flushed_here != flush_drop) begin
        flush_owed_q <= flushed_here ? flush_owed_q + 1'b1 : flush_owed_q - 1'b1;
      end
    end

    always_comb begin
      buf_ctl_event[l]          = '0;
      buf_ctl_event[l].sym_drop = wr_ctl_drop[l] || flush_drop;
      buf_ctl_event[l].sym_sent = sent_here && !rd_buf_sent.ref_sym;
      buf_ctl_event[l].ref_sent = sent_here && rd_buf_sent.ref_sym;
    end
  end

  // The line configuration has nothing for the buffer
  logic unused_line_cfg;
  assign unused_line_cfg = ^ctl_line_cfg;

endmodule
