// Pins of the vectoring block

interface gmb_vec_tb_if (
    input logic clk
);
  import gmb_vec_pkg::*;

  logic                         rst_n;

  // APB
  logic [  VecApbAddrWidth-1:0] paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [  VecApbDataWidth-1:0] pwdata;
  logic [                  3:0] pstrb;
  logic [                  2:0] pprot;
  logic [  VecApbDataWidth-1:0] prdata;
  logic                         pready;
  logic                         pslverr;

  // Upstream
  logic                         s_us_tvalid;
  logic                         s_us_tready;
  logic [ 2*VecUsPartWidth-1:0] s_us_tdata;
  logic [     VecLineWidth-1:0] s_us_tid;
  logic [   VecUsUserWidth-1:0] s_us_tuser;
  logic                         s_us_tlast;
  logic                         m_us_tvalid;
  logic                         m_us_tready;
  logic [ 2*VecUsPartWidth-1:0] m_us_tdata;
  logic [     VecLineWidth-1:0] m_us_tid;
  logic [   VecUsUserWidth-1:0] m_us_tuser;
  logic                         m_us_tlast;

  // Downstream
  logic                         s_ds_tvalid;
  logic                         s_ds_tready;
  logic [ 2*VecDsPartWidth-1:0] s_ds_tdata;
  logic [     VecLineWidth-1:0] s_ds_tid;
  logic [   VecDsUserWidth-1:0] s_ds_tuser;
  logic                         s_ds_tlast;
  logic                         m_ds_tvalid;
  logic                         m_ds_tready;
  logic [ 2*VecDsPartWidth-1:0] m_ds_tdata;
  logic [     VecLineWidth-1:0] m_ds_tid;
  logic [   VecDsUserWidth-1:0] m_ds_tuser;
  logic                         m_ds_tlast;

  // Error reports
  logic                         s_err_tvalid;
  logic                         s_err_tready;
  logic [2*VecErrPartWidth-1:0] s_err_tdata;
  logic [     VecLineWidth-1:0] s_err_tid;
  logic [  VecErrUserWidth-1:0] s_err_tuser;
  logic                         s_err_tlast;

  logic                         irq;

endinterface
