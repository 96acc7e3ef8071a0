// CPE build: one line, two samples per AFE beat

module gmb_eq_cpe
  import gmb_pkg::*;
#(
    localparam int unsigned Lines = BuildCpe.num_lines
) (
    input logic clk,
    input logic rst_n,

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

    input  logic                        s_afe_tvalid,
    output logic                        s_afe_tready,
    input  logic [2*AfeSampleWidth-1:0] s_afe_tdata,

    output logic                              m_fft_tvalid,
    input  logic                              m_fft_tready,
    output logic [         2*TeqOutWidth-1:0] m_fft_tdata,
    output logic [             LineWidth-1:0] m_fft_tid,
    output logic [SymTagWidth+Log2nWidth-1:0] m_fft_tuser,
    output logic                              m_fft_tlast,

    input  logic                   s_fft_tvalid,
    output logic                   s_fft_tready,
    input  logic [2*ToneWidth-1:0] s_fft_tdata,
    input  logic [  LineWidth-1:0] s_fft_tid,
    input  logic [SymTagWidth-1:0] s_fft_tuser,
    input  logic                   s_fft_tlast,

    output logic                              m_dmp_tvalid,
    input  logic                              m_dmp_tready,
    output logic [  2*EqWidth+2*ErrWidth-1:0] m_dmp_tdata,
    output logic [             LineWidth-1:0] m_dmp_tid,
    output logic [ToneIndexWidth+BitsWidth:0] m_dmp_tuser,
    output logic                              m_dmp_tlast,

    output logic [Lines-1:0][VcxoWidth-1:0] vcxo_word,
    output logic [Lines-1:0]                vcxo_update,

    output logic irq
);

  gmb_eq_core #(
      .NUM_LINES       (BuildCpe.num_lines),
      .LOG2N_MAX       (BuildCpe.log2n_max),
      .SAMPLES_PER_BEAT(BuildCpe.samples_per_beat),
      .TEQ_MULTS       (BuildCpe.teq_mults),
      .COR_LANES       (BuildCpe.cor_lanes),
      .DESC_DEPTH      (BuildCpe.desc_depth)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .s_afe_tvalid(s_afe_tvalid),
      .s_afe_tready(s_afe_tready),
      .s_afe_tdata (s_afe_tdata),
      .s_afe_tid   ({LineWidth{1'b0}}),
      .m_fft_tvalid(m_fft_tvalid),
      .m_fft_tready(m_fft_tready),
      .m_fft_tdata (m_fft_tdata),
      .m_fft_tid   (m_fft_tid),
      .m_fft_tuser (m_fft_tuser),
      .m_fft_tlast (m_fft_tlast),
      .s_fft_tvalid(s_fft_tvalid),
      .s_fft_tready(s_fft_tready),
      .s_fft_tdata (s_fft_tdata),
      .s_fft_tid   (s_fft_tid),
      .s_fft_tuser (s_fft_tuser),
      .s_fft_tlast (s_fft_tlast),
      .m_dmp_tvalid(m_dmp_tvalid),
      .m_dmp_tready(m_dmp_tready),
      .m_dmp_tdata (m_dmp_tdata),
      .m_dmp_tid   (m_dmp_tid),
      .m_dmp_tuser (m_dmp_tuser),
      .m_dmp_tlast (m_dmp_tlast),
      .vcxo_word   (vcxo_word),
      .vcxo_update (vcxo_update),
      .irq         (irq)
  );

endmodule
