// Coefficient row store of one direction
//
// One row per tone and row line sits in a one-port SRAM. The matrix reads a
// row whenever it asks, and every change is a read-modify-write of the whole
// row in the free cycles. A pending list keeps any request on a row that is
// between its read and its write waiting, so changes on one row land in
// acceptance order while changes on other rows overlap. The head slot's
// operation and row, and whether it owes the window an answer, are copied
// into flops a cycle ahead, so the window's answer comes straight from flops.

module gmb_vec_coef_store
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PEND_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic accept_enable,

    // Datapath reads
    input  logic                       mat_coef_rd_valid,
    input  logic [VecRowAddrWidth-1:0] mat_coef_rd_row,
    output logic [    VecRowWidth-1:0] coef_mat_rd_data,

    // Updates
    input  logic              upd_coef_req_valid,
    output logic              coef_upd_req_ready,
    input  gmb_vec_coef_req_t upd_coef_req,

    // APB window
    input  logic                                ctl_coef_req_valid,
    output logic                                coef_ctl_req_ready,
    input  gmb_vec_coef_req_t                   ctl_coef_req,
    output logic                                coef_ctl_rsp_valid,
    output logic              [VecRowWidth-1:0] coef_ctl_rsp_row,

    // Clear engine
    input  logic                       clr_coef_req_valid,
    output logic                       coef_clr_req_ready,
    input  logic [VecRowAddrWidth-1:0] clr_coef_req_row,
    input  logic [       VecTerms-1:0] clr_coef_req_term_en,
    output logic                       coef_clr_busy
);

  localparam int unsigned SlotWidth = (PEND_DEPTH > 1) ? $clog2(PEND_DEPTH) : 1;
  localparam int unsigned Sources = 3;
  localparam int unsigned SourceCtl = 0;
  localparam int unsigned SourceUpd = 1;
  localparam int unsigned SourceClr = 2;

  typedef enum logic [1:0] {
    FROM_CTL = 2'd0,
    FROM_UPD = 2'd1,
    FROM_CLR = 2'd2
  } source_e;

  typedef logic signed [VecCoefWidth-1:0] part_t;

  logic              [        Sources-1:0][VecRowAddrWidth-1:0] query_row;
  logic              [        Sources-1:0]                      query_hit;
  logic                                                         pend_full;
  logic                                                         accept_valid;
  logic              [      SlotWidth-1:0]                      accept_slot;
  gmb_vec_coef_req_t                                            accept_req;
  source_e                                                      accept_source;
  logic                                                         read_valid;
  logic              [      SlotWidth-1:0]                      read_slot;
  logic              [VecRowAddrWidth-1:0]                      read_row;
  logic                                                         read_issue;
  logic                                                         ready_mark;
  logic              [      SlotWidth-1:0]                      ready_slot;
  logic                                                         head_valid;
  logic                                                         head_valid_next;
  logic              [VecRowAddrWidth-1:0]                      head_row;
  logic                                                         retire;
  logic              [     PEND_DEPTH-1:0]                      slot_valid;

  gmb_vec_coef_req_t                                            slot_req_q      [PEND_DEPTH];
  source_e                                                      slot_source_q   [PEND_DEPTH];
  logic              [    VecRowWidth-1:0]                      slot_row_q      [PEND_DEPTH];

  logic              [      SlotWidth-1:0]                      next_head_slot;
  gmb_vec_coef_op_e                                             head_op_q;
  logic                                                         ctl_answer_q;
  logic              [    VecRowWidth-1:0]                      head_data_q;

  logic                                                         ctl_grant;
  logic                                                         upd_grant;
  logic                                                         clr_grant;
  logic                                                         ram_free;
  logic                                                         head_write;
  logic                                                         head_answer;
  logic                                                         ram_en;
  logic                                                         ram_we;
  logic              [VecRowAddrWidth-1:0]                      ram_addr;
  logic              [    VecRowWidth-1:0]                      ram_rdata;

  logic                                                         mat_rd_q;
  logic              [VecRowAddrWidth-1:0]                      mat_row_q;
  logic                                                         rmw_valid_s1;
  logic              [      SlotWidth-1:0]                      rmw_slot_s1;
  logic                                                         rmw_valid_s2;
  gmb_vec_coef_req_t                                            rmw_req_s2;
  logic              [    VecRowWidth-1:0]                      rmw_row_s2;
  logic              [    VecRowWidth-1:0]                      rmw_new_row;

  // Acceptance, APB first, then update, then clear. A waiting window request
  // holds the other sources back, so that nothing new queues ahead of it and
  // the window access stays within its bound.
  assign query_row[SourceCtl] = ctl_coef_req.row;
  assign query_row[SourceUpd] = upd_coef_req.row;
  assign query_row[SourceClr] = clr_coef_req_row;

  assign ctl_grant = accept_enable && !pend_full && ctl_coef_req_valid && !query_hit[SourceCtl];
  assign upd_grant = accept_enable && !pend_full && upd_coef_req_valid && !query_hit[SourceUpd]
      && !ctl_coef_req_valid;
  assign clr_grant = accept_enable && !pend_full && clr_coef_req_valid && !query_hit[SourceClr]
      && !ctl_coef_req_valid && !upd_grant;

  assign coef_ctl_req_ready = ctl_grant;
  assign coef_upd_req_ready = upd_grant;
  assign coef_clr_req_ready = clr_grant;
  assign accept_valid = ctl_grant || upd_grant || clr_grant;

  always_comb begin
    accept_req    = ctl_coef_req;
    accept_source = FROM_CTL;
    if (upd_grant) begin
      accept_req    = upd_coef_req;
      accept_source = FROM_UPD;
    end else if (clr_grant) begin
      accept_req         = '0;
      accept_req.op      = COEF_OP_CLEAR;
      accept_req.row     = clr_coef_req_row;
      accept_req.term_en = clr_coef_req_term_en;
      accept_source      = FROM_CLR;
    end
  end

  gmb_vec_coef_pend #(
      .DEPTH  (PEND_DEPTH),
      .QUERIES(Sources)
  ) u_pend (
      .clk            (clk),
      .rst_n          (rst_n),
      .query_row      (query_row),
      .query_hit      (query_hit),
      .pend_full      (pend_full),
      .accept_valid   (accept_valid),
      .accept_row     (accept_req.row),
      .accept_slot    (accept_slot),
      .read_valid     (read_valid),
      .read_slot      (read_slot),
      .read_row       (read_row),
      .read_issue     (read_issue),
      .ready_mark     (ready_mark),
      .ready_slot     (ready_slot),
      .head_valid     (head_valid),
      .head_valid_next(head_valid_next),
      .head_slot_next (next_head_slot),
      .head_row       (head_row),
      .retire         (retire),
      .slot_valid     (slot_valid)
  );

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      slot_req_q[accept_slot]    <= accept_req;
      slot_source_q[accept_slot] <= accept_source;
    end
  end

  always_comb begin
    coef_clr_busy = 1'b0;
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (slot_valid[slot] && slot_source_q[slot] == FROM_CLR) begin
        coef_clr_busy = 1'b1;
      end
    end
  end

  // Copies of the head slot of the next cycle
  // The pending list names that slot: the head, or the next one when the
  // head retires. A slot row is written only in the cycle it becomes ready,
  // so that write is merged here. A window answer due at the head is kept
  // apart from the RAM schedule so that prdata does not wait behind the write
  // select's fan-out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_answer_q <= 1'b0;
    end else begin
      ctl_answer_q <= head_valid_next && slot_source_q[next_head_slot] == FROM_CTL;
    end
  end

  always_ff @(posedge clk) begin
    head_op_q <= slot_req_q[next_head_slot].op;
    head_data_q <= (ready_mark && ready_slot == next_head_slot) ? rmw_new_row
        : slot_row_q[next_head_slot];
  end

  // RAM port, matrix first, then the head write, then the next read. The
  // matrix read is registered first to keep the port off the macro pins, and
  // its data leaves straight from the RAM in the cycle after.
  assign ram_free = !mat_rd_q;
  assign head_answer = head_valid && head_op_q == COEF_OP_READ;
  assign head_write = ram_free && head_valid && !head_answer;
  assign read_issue = ram_free && !head_write && read_valid;
  assign retire = head_write || head_answer;

  always_comb begin
    ram_en   = 1'b1;
    ram_we   = 1'b0;
    ram_addr = mat_row_q;
    if (head_write) begin
      ram_we   = 1'b1;
      ram_addr = head_row;
    end else if (read_issue) begin
      ram_addr = read_row;
    end else if (!mat_rd_q) begin
      ram_en = 1'b0;
    end
  end

  gmb_ram_sp #(
      .DEPTH(VecRows),
      .WIDTH(VecRowWidth)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(head_data_q),
      .ram_rdata(ram_rdata)
  );

  // Read data, one cycle after the RAM read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_rd_q     <= 1'b0;
      rmw_valid_s1 <= 1'b0;
      rmw_valid_s2 <= 1'b0;
    end else begin
      mat_rd_q     <= mat_coef_rd_valid;
      rmw_valid_s1 <= read_issue;
      rmw_valid_s2 <= rmw_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      rmw_slot_s1 <= read_slot;
    end
    if (mat_coef_rd_valid) begin
      mat_row_q <= mat_coef_rd_row;
    end
    if (rmw_valid_s1) begin
      rmw_row_s2 <= ram_rdata;
      rmw_req_s2 <= slot_req_q[rmw_slot_s1];
    end
  end

  // Row change
  always_comb begin
    rmw_new_row = rmw_row_s2;
    for (int unsigned term = 0; term < VecTerms; term++) begin
      gmb_vec_delta_t delta;
      part_t          old_re;
      part_t          old_im;
      part_t          new_re;
      part_t          new_im;

      delta  = rmw_req_s2.data[term];
      old_re = rmw_row_s2[term*VecTermWidth+:VecCoefWidth];
      old_im = rmw_row_s2[term*VecTermWidth+VecCoefWidth+:VecCoefWidth];
      new_re = old_re;
      new_im = old_im;
      if (rmw_req_s2.term_en[term]) begin
        unique case (rmw_req_s2.op)
          COEF_OP_WRITE: begin
            new_re = delta.re[VecCoefWidth-1:0];
            new_im = delta.im[VecCoefWidth-1:0];
          end
          COEF_OP_SUB: begin
            new_re = sat_sub(old_re, delta.re);
            new_im = sat_sub(old_im, delta.im);
          end
          COEF_OP_CLEAR: begin
            new_re = '0;
            new_im = '0;
          end
          default: ;
        endcase
      end
      rmw_new_row[term*VecTermWidth+:VecTermWidth] = {new_im, new_re};
    end
  end

  function automatic part_t sat_sub(input part_t value,
                                    input logic signed [VecDeltaWidth-1:0] delta);
    localparam int unsigned DiffWidth = VecDeltaWidth + 1;
    localparam logic signed [DiffWidth-1:0] PartMax = DiffWidth'(2 ** (VecCoefWidth - 1) - 1);
    localparam logic signed [DiffWidth-1:0] PartMin = -DiffWidth'(2 ** (VecCoefWidth - 1));
    logic signed [DiffWidth-1:0] difference;

    difference = DiffWidth'(value) - DiffWidth'(delta);
    if (difference > PartMax) begin
      return part_t'(PartMax);
    end
    if (difference < PartMin) begin
      return part_t'(PartMin);
    end
    return part_t'(difference);
  endfunction

  // The row address of a change is taken from the pending list
  logic unused_row;
  assign unused_row = ^rmw_req_s2.row;

  assign ready_mark = rmw_valid_s2;

  always_ff @(posedge clk) begin
    if (ready_mark) begin
      slot_row_q[ready_slot] <= rmw_new_row;
    end
  end

  // APB answers, in the cycle the row is written or, for a read, retires,
  // from the head copies
  assign coef_mat_rd_data   = ram_rdata;
  assign coef_ctl_rsp_valid = ctl_answer_q && (head_op_q == COEF_OP_READ || ram_free);
  assign coef_ctl_rsp_row   = head_data_q;

endmodule
