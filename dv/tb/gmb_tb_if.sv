// Pins of the block under test, sized for the core

interface gmb_tb_if (
    input logic clk
);
  import gmb_pkg::*;

  logic                                             rst_n;

  // APB
  logic [          ApbAddrWidth-1:0]                paddr;
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic [          ApbDataWidth-1:0]                pwdata;
  logic [                       3:0]                pstrb;
  logic [                       2:0]                pprot;
  logic [          ApbDataWidth-1:0]                prdata;
  logic                                             pready;
  logic                                             pslverr;

  // AFE
  logic                                             s_afe_tvalid;
  logic                                             s_afe_tready;
  logic [      2*AfeSampleWidth-1:0]                s_afe_tdata;
  logic [             LineWidth-1:0]                s_afe_tid;

  // FFT out
  logic                                             m_fft_tvalid;
  logic                                             m_fft_tready;
  logic [         2*TeqOutWidth-1:0]                m_fft_tdata;
  logic [             LineWidth-1:0]                m_fft_tid;
  logic [SymTagWidth+Log2nWidth-1:0]                m_fft_tuser;
  logic                                             m_fft_tlast;

  // FFT return
  logic                                             s_fft_tvalid;
  logic                                             s_fft_tready;
  logic [           2*ToneWidth-1:0]                s_fft_tdata;
  logic [             LineWidth-1:0]                s_fft_tid;
  logic [           SymTagWidth-1:0]                s_fft_tuser;
  logic                                             s_fft_tlast;

  // Demapper
  logic                                             m_dmp_tvalid;
  logic                                             m_dmp_tready;
  logic [  2*EqWidth+2*ErrWidth-1:0]                m_dmp_tdata;
  logic [             LineWidth-1:0]                m_dmp_tid;
  logic [ToneIndexWidth+BitsWidth:0]                m_dmp_tuser;
  logic                                             m_dmp_tlast;

  // VCXO and interrupt
  logic [              LinesMax-1:0][VcxoWidth-1:0] vcxo_word;
  logic [              LinesMax-1:0]                vcxo_update;
  logic                                             irq;

endinterface
