// Reference-symbol RAM and its port arbiter
//
// Each line owns N_max/2 words of two 16-bit samples. A correlator read is
// registered here and takes the port in the next cycle, ahead of everything
// else, because the correlator cannot wait. A table access from control takes
// the port in the cycle it arrives, when the correlator leaves it free, and
// answers two cycles later. The framer's read engine gets the cycles left.

module gmb_frm_buffer_ref
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter  int unsigned NUM_LINES    = 1,
    parameter  int unsigned LOG2N_MAX    = 14,
    localparam int unsigned RefAddrWidth = $clog2(NUM_LINES << (LOG2N_MAX - 1)),
    localparam int unsigned RefWordAddrWidth = LOG2N_MAX - 1
) (
    input logic clk,
    input logic rst_n,

    // Table window
    input  logic         ctl_ref_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         ref_ctl_tbl_ack,
    output gmb_tbl_rsp_t ref_ctl_tbl_rsp,

    // Correlator reads, data two cycles after the request
    input  logic                        cor_ref_rd_valid,
    input  logic [       LineWidth-1:0] cor_ref_rd_line,
    input  logic [RefWordAddrWidth-1:0] cor_ref_rd_word,
    output logic [    RefWordWidth-1:0] ref_cor_rd_data,

    // Framer read engine
    output logic                    ref_rd_grant,
    input  logic                    rd_ref_read,
    input  logic [RefAddrWidth-1:0] rd_ref_addr,
    output logic [RefWordWidth-1:0] ref_rd_data
);

  localparam int unsigned RefDepth = NUM_LINES << (LOG2N_MAX - 1);
  localparam int unsigned RefPtrWidth = LOG2N_MAX - 1;

  logic                    table_issue;
  logic                    table_busy_q;
  logic                    table_read_s1;
  logic                    table_access_s1;
  logic [RefAddrWidth-1:0] table_addr;
  logic                    cor_read_s1;
  logic [RefAddrWidth-1:0] cor_addr_s1;

  logic                    ram_en;
  logic                    ram_we;
  logic [RefAddrWidth-1:0] ram_addr;
  logic [RefWordWidth-1:0] ram_rdata;

  // Correlator request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_read_s1 <= 1'b0;
    end else begin
      cor_read_s1 <= cor_ref_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_addr_s1 <= '0;
    end else if (cor_ref_rd_valid) begin
      cor_addr_s1 <= RefAddrWidth'({cor_ref_rd_line, cor_ref_rd_word});
    end
  end

  assign ref_cor_rd_data = ram_rdata;

  // Table access
  // The request stays valid through its acknowledge, so the busy flag holds
  // until the acknowledge has gone out to avoid serving it twice.
  assign table_issue = ctl_ref_tbl_valid && !table_busy_q && !cor_read_s1;
  assign table_addr = RefAddrWidth'({ctl_tbl_req.line, ctl_tbl_req.entry[RefPtrWidth-1:0]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy_q <= 1'b0;
    end else if (table_issue) begin
      table_busy_q <= 1'b1;
    end else if (ref_ctl_tbl_ack) begin
      table_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_access_s1 <= 1'b0;
      table_read_s1   <= 1'b0;
    end else begin
      table_access_s1 <= table_issue;
      table_read_s1   <= table_issue && !ctl_tbl_req.write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ctl_tbl_ack <= 1'b0;
    end else begin
      ref_ctl_tbl_ack <= table_access_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ctl_tbl_rsp <= '0;
    end else if (table_access_s1) begin
      ref_ctl_tbl_rsp <= '{rdata: TableDataWidth'(table_read_s1 ? ram_rdata : '0), err: 1'b0};
    end
  end

  // Port arbitration
  assign ref_rd_grant = !table_issue && !cor_read_s1;
  assign ram_en = cor_read_s1 || table_issue || rd_ref_read;
  assign ram_we = table_issue && ctl_tbl_req.write;
  assign ram_addr = cor_read_s1 ? cor_addr_s1 : table_issue ? table_addr : rd_ref_addr;

  gmb_ram_sp #(
      .DEPTH(RefDepth),
      .WIDTH(RefWordWidth)
  ) u_ref_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ctl_tbl_req.wdata[RefWordWidth-1:0]),
      .ram_rdata(ram_rdata)
  );

  assign ref_rd_data = ram_rdata;

  // Request bits beyond the reference window
  logic unused_request_bits;
  assign unused_request_bits = ^{
    ctl_tbl_req.entry[TableAddrWidth-1:RefPtrWidth],
    ctl_tbl_req.wdata[TableDataWidth-1:RefWordWidth]
  };

endmodule
