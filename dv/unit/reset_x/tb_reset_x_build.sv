// One build held idle through reset from an unknown state

`timescale 1ps / 1ps

module tb_reset_x_build #(
    parameter bit LineCard = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic checking,
    input  logic read_start,
    output logic read_done,
    output int   errors
);
  import gmb_pkg::*;

  localparam int unsigned Lines = LineCard ? BuildLineCard.num_lines : BuildCpe.num_lines;
  localparam int unsigned AfeDataWidth = LineCard ? AfeSampleWidth : 2 * AfeSampleWidth;
  localparam int AccessLimit = 64;
  localparam string Name = LineCard ? "line card" : "CPE";

  logic [          ApbAddrWidth-1:0]                paddr;
  logic                                             psel;
  logic                                             penable;
  logic [          ApbDataWidth-1:0]                prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             s_afe_tready;
  logic                                             m_fft_tvalid;
  logic [         2*TeqOutWidth-1:0]                m_fft_tdata;
  logic [             LineWidth-1:0]                m_fft_tid;
  logic [SymTagWidth+Log2nWidth-1:0]                m_fft_tuser;
  logic                                             m_fft_tlast;
  logic                                             s_fft_tready;
  logic                                             m_dmp_tvalid;
  logic [  2*EqWidth+2*ErrWidth-1:0]                m_dmp_tdata;
  logic [             LineWidth-1:0]                m_dmp_tid;
  logic [ToneIndexWidth+BitsWidth:0]                m_dmp_tuser;
  logic                                             m_dmp_tlast;
  logic [                 Lines-1:0][VcxoWidth-1:0] vcxo_word;
  logic [                 Lines-1:0]                vcxo_update;
  logic                                             irq;

  if (LineCard) begin : g_lc
    gmb_eq_lc u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .paddr       (paddr),
        .psel        (psel),
        .penable     (penable),
        .pwrite      (1'b0),
        .pwdata      ('0),
        .pstrb       ('0),
        .pprot       ('0),
        .prdata      (prdata),
        .pready      (pready),
        .pslverr     (pslverr),
        .s_afe_tvalid(1'b0),
        .s_afe_tready(s_afe_tready),
        .s_afe_tdata ('0),
        .s_afe_tid   ('0),
        .m_fft_tvalid(m_fft_tvalid),
        .m_fft_tready(1'b1),
        .m_fft_tdata (m_fft_tdata),
        .m_fft_tid   (m_fft_tid),
        .m_fft_tuser (m_fft_tuser),
        .m_fft_tlast (m_fft_tlast),
        .s_fft_tvalid(1'b0),
        .s_fft_tready(s_fft_tready),
        .s_fft_tdata ('0),
        .s_fft_tid   ('0),
        .s_fft_tuser ('0),
        .s_fft_tlast (1'b0),
        .m_dmp_tvalid(m_dmp_tvalid),
        .m_dmp_tready(1'b1),
        .m_dmp_tdata (m_dmp_tdata),
        .m_dmp_tid   (m_dmp_tid),
        .m_dmp_tuser (m_dmp_tuser),
        .m_dmp_tlast (m_dmp_tlast),
        .vcxo_word   (vcxo_word),
        .vcxo_update (vcxo_update),
        .irq         (irq)
    );
  end else begin : g_cpe
    gmb_eq_cpe u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .paddr       (paddr),
        .psel        (psel),
        .penable     (penable),
        .pwrite      (1'b0),
        .pwdata      ('0),
        .pstrb       ('0),
        .pprot       ('0),
        .prdata      (prdata),
        .pready      (pready),
        .pslverr     (pslverr),
        .s_afe_tvalid(1'b0),
        .s_afe_tready(s_afe_tready),
        .s_afe_tdata ('0),
        .m_fft_tvalid(m_fft_tvalid),
        .m_fft_tready(1'b1),
        .m_fft_tdata (m_fft_tdata),
        .m_fft_tid   (m_fft_tid),
        .m_fft_tuser (m_fft_tuser),
        .m_fft_tlast (m_fft_tlast),
        .s_fft_tvalid(1'b0),
        .s_fft_tready(s_fft_tready),
        .s_fft_tdata ('0),
        .s_fft_tid   ('0),
        .s_fft_tuser ('0),
        .s_fft_tlast (1'b0),
        .m_dmp_tvalid(m_dmp_tvalid),
        .m_dmp_tready(1'b1),
        .m_dmp_tdata (m_dmp_tdata),
        .m_dmp_tid   (m_dmp_tid),
        .m_dmp_tuser (m_dmp_tuser),
        .m_dmp_tlast (m_dmp_tlast),
        .vcxo_word   (vcxo_word),
        .vcxo_update (vcxo_update),
        .irq         (irq)
    );
  end

  // Control outputs, sampled away from the clock edge
  always @(negedge clk) begin
    if (checking) begin
      if ($isunknown(
              {pready, pslverr, s_afe_tready, m_fft_tvalid, m_fft_tlast, s_fft_tready}
          ) || $isunknown(
              {m_dmp_tvalid, m_dmp_tlast, vcxo_word, vcxo_update, irq}
          )) begin
        errors++;
        if (errors <= 10) begin
          $display("GMB-RESET-X %s: unknown control output at %0t", Name, $time);
          $display("  pready %b pslverr %b afe_tready %b fft_tvalid %b fft_tlast %b fft_tready %b",
                   pready, pslverr, s_afe_tready, m_fft_tvalid, m_fft_tlast, s_fft_tready);
          $display("  dmp_tvalid %b dmp_tlast %b vcxo_word %h vcxo_update %b irq %b", m_dmp_tvalid,
                   m_dmp_tlast, vcxo_word, vcxo_update, irq);
        end
      end
      if (!rst_n && s_afe_tready !== 1'b0) begin
        errors++;
        $display("GMB-RESET-X %s: AFE port not refusing in reset at %0t", Name, $time);
      end
    end
  end

  // One APB read of the first register, which must end with a known answer
  initial begin
    errors    = 0;
    read_done = 1'b0;
    paddr     = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    wait (read_start);
    @(posedge clk);
    psel <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    for (int waited = 0; waited < AccessLimit; waited++) begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    if (pready !== 1'b1 || $isunknown({prdata, pslverr})) begin
      errors++;
      $display("GMB-RESET-X %s: first read ends with pready %b pslverr %b prdata %h", Name, pready,
               pslverr, prdata);
    end
    psel      <= 1'b0;
    penable   <= 1'b0;
    read_done <= 1'b1;
  end

endmodule
