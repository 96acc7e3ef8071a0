// Vectoring block released from reset out of an unknown state

`timescale 1ps / 1ps

module tb_reset_x_vec;
  import gmb_vec_pkg::*;

  localparam int ResetCycles = 16;
  localparam int CheckedCycles = 2000;
  localparam int AccessLimit = 64;

  logic clk = 1'b0;
  always begin
    #1286 clk = 1'b1;
    #1287 clk = 1'b0;
  end

  logic                        rst_n;
  logic                        checking;
  int                          errors;

  logic [ VecApbAddrWidth-1:0] paddr;
  logic                        psel;
  logic                        penable;
  logic [ VecApbDataWidth-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        s_us_tready;
  logic                        m_us_tvalid;
  logic [2*VecUsPartWidth-1:0] m_us_tdata;
  logic [    VecLineWidth-1:0] m_us_tid;
  logic [  VecUsUserWidth-1:0] m_us_tuser;
  logic                        m_us_tlast;
  logic                        s_ds_tready;
  logic                        m_ds_tvalid;
  logic [2*VecDsPartWidth-1:0] m_ds_tdata;
  logic [    VecLineWidth-1:0] m_ds_tid;
  logic [  VecDsUserWidth-1:0] m_ds_tuser;
  logic                        m_ds_tlast;
  logic                        s_err_tready;
  logic                        irq;

  gmb_vec u_dut (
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
      .s_us_tvalid (1'b0),
      .s_us_tready (s_us_tready),
      .s_us_tdata  ('0),
      .s_us_tid    ('0),
      .s_us_tuser  ('0),
      .s_us_tlast  (1'b0),
      .m_us_tvalid (m_us_tvalid),
      .m_us_tready (1'b1),
      .m_us_tdata  (m_us_tdata),
      .m_us_tid    (m_us_tid),
      .m_us_tuser  (m_us_tuser),
      .m_us_tlast  (m_us_tlast),
      .s_ds_tvalid (1'b0),
      .s_ds_tready (s_ds_tready),
      .s_ds_tdata  ('0),
      .s_ds_tid    ('0),
      .s_ds_tuser  ('0),
      .s_ds_tlast  (1'b0),
      .m_ds_tvalid (m_ds_tvalid),
      .m_ds_tready (1'b1),
      .m_ds_tdata  (m_ds_tdata),
      .m_ds_tid    (m_ds_tid),
      .m_ds_tuser  (m_ds_tuser),
      .m_ds_tlast  (m_ds_tlast),
      .s_err_tvalid(1'b0),
      .s_err_tready(s_err_tready),
      .s_err_tdata ('0),
      .s_err_tid   ('0),
      .s_err_tuser ('0),
      .s_err_tlast (1'b0),
      .irq         (irq)
  );

  // Control outputs, sampled away from the clock edge
  always @(negedge clk) begin
    if (checking) begin
      if ($isunknown(
              {pready, pslverr, s_us_tready, m_us_tvalid, s_ds_tready, m_ds_tvalid, s_err_tready, irq}
          ) || (m_us_tvalid && $isunknown(
              m_us_tlast
          )) || (m_ds_tvalid && $isunknown(
              m_ds_tlast
          ))) begin
        errors++;
        if (errors <= 10) begin
          $display("GMB-RESET-X vec: unknown control output at %0t", $time);
          $display("  pready %b pslverr %b us_tready %b us_tvalid %b us_tlast %b", pready, pslverr,
                   s_us_tready, m_us_tvalid, m_us_tlast);
          $display("  ds_tready %b ds_tvalid %b ds_tlast %b err_tready %b irq %b", s_ds_tready,
                   m_ds_tvalid, m_ds_tlast, s_err_tready, irq);
        end
      end

      // Nothing is offered or taken in reset
      if (!rst_n && {s_us_tready, s_ds_tready, s_err_tready, m_us_tvalid, m_ds_tvalid} !== '0) begin
        errors++;
        $display("GMB-RESET-X vec: port active in reset at %0t", $time);
      end

      // Idle inputs leave the outputs idle
      if (rst_n && {m_us_tvalid, m_ds_tvalid} !== '0) begin
        errors++;
        $display("GMB-RESET-X vec: symbol out of an idle block at %0t", $time);
      end
    end
  end

  // Reset, then one APB read of the first register, which must end with a
  // known answer
  initial begin
    errors   = 0;
    rst_n    = 1'b0;
    checking = 1'b0;
    paddr    = '0;
    psel     = 1'b0;
    penable  = 1'b0;

    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #100 rst_n = 1'b1;
    repeat (32) @(posedge clk);

    psel <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    for (int waited = 0; waited < AccessLimit; waited++) begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    if (pready !== 1'b1 || $isunknown({prdata, pslverr})) begin
      errors++;
      $display("GMB-RESET-X vec: first read ends with pready %b pslverr %b prdata %h", pready,
               pslverr, prdata);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (CheckedCycles) @(posedge clk);

    if (errors == 0) $display("GMB-RESULT PASS reset_x_vec");
    else $display("GMB-RESULT FAIL reset_x_vec, %0d errors", errors);
    $finish;
  end

endmodule
