// Interrupt status (write 1 to clear) and enable register

module gmb_ctl_irq
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
#(
    parameter int unsigned             WIDTH = 8,
    parameter logic        [WIDTH-1:0] USED  = '1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [       WIDTH-1:0] irq_event,
    input  logic                    status_write,
    input  logic                    enable_write,
    input  logic [ApbDataWidth-1:0] wdata,
    input  logic [   StrbWidth-1:0] strb,
    output logic [       WIDTH-1:0] status,
    output logic [       WIDTH-1:0] enable,
    output logic                    pending
);

  logic [WIDTH-1:0] status_q;
  logic [WIDTH-1:0] enable_q;
  logic [WIDTH-1:0] clear_bits;

  assign clear_bits = status_write ? WIDTH'(wdata & strobe_mask(strb)) : '0;

  // An event in the cycle of the clearing write keeps its bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (status_write || (|irq_event)) begin
      status_q <= (status_q & ~clear_bits) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (enable_write) begin
      enable_q <= WIDTH'(strobe_merge(ApbDataWidth'(enable_q), wdata, strb)) & USED;
    end
  end

  assign status  = status_q;
  assign enable  = enable_q;
  assign pending = |(status_q & enable_q);

endmodule
