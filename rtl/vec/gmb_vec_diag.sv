// Upstream direct-path store
//
// Each row holds D of one line and tone with its reciprocal R, in a one-port
// SRAM that the matrix reads whenever it asks. A change reads the row, forms
// the new D, runs it through the reciprocal pipeline and writes D and R back
// together, so R always stands beside its own D. The pending list spans the
// whole trip, so a second request on a row waits for the first write. The
// head slot's operation, source and row are copied into flops a cycle ahead,
// so the answers to the window and the update unit come straight from flops.

module gmb_vec_diag
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PEND_DEPTH = 9
) (
    input logic clk,
    input logic rst_n,
    input logic accept_enable,

    // Datapath reads
    input  logic                                    mat_diag_rd_valid,
    input  logic              [VecRowAddrWidth-1:0] mat_diag_rd_row,
    output gmb_vec_diag_row_t                       diag_mat_rd_data,

    // Update unit
    input  logic              upd_diag_req_valid,
    output logic              diag_upd_req_ready,
    input  gmb_vec_diag_req_t upd_diag_req,
    output logic              diag_upd_rsp_valid,
    output gmb_vec_diag_row_t diag_upd_rsp_row,

    // APB window
    input  logic              ctl_diag_req_valid,
    output logic              diag_ctl_req_ready,
    input  gmb_vec_diag_req_t ctl_diag_req,
    output logic              diag_ctl_rsp_valid,
    output gmb_vec_diag_row_t diag_ctl_rsp_row,

    // Clear engine
    input  logic                       clr_diag_req_valid,
    output logic                       diag_clr_req_ready,
    input  logic [VecRowAddrWidth-1:0] clr_diag_req_row,
    output logic                       diag_clr_busy
);

  localparam int unsigned SlotWidth = (PEND_DEPTH > 1) ? $clog2(PEND_DEPTH) : 1;
  localparam int unsigned RowWidth = $bits(gmb_vec_diag_row_t);
  localparam int unsigned Sources = 3;
  localparam int unsigned SourceCtl = 0;
  localparam int unsigned SourceUpd = 1;
  localparam int unsigned SourceClr = 2;
  localparam int unsigned SumWidth = VecDiagDeltaWidth + 1;

  typedef enum logic [1:0] {
    FROM_CTL = 2'd0,
    FROM_UPD = 2'd1,
    FROM_CLR = 2'd2
  } source_e;

  typedef logic signed [VecDiagPartWidth-1:0] part_t;

  logic              [          Sources-1:0][VecRowAddrWidth-1:0] query_row;
  logic              [          Sources-1:0]                      query_hit;
  logic                                                           pend_full;
  logic                                                           accept_valid;
  logic              [        SlotWidth-1:0]                      accept_slot;
  gmb_vec_diag_req_t                                              accept_req;
  source_e                                                        accept_source;
  logic                                                           read_valid;
  logic              [        SlotWidth-1:0]                      read_slot;
  logic              [  VecRowAddrWidth-1:0]                      read_row;
  logic                                                           read_issue;
  logic                                                           ready_mark;
  logic              [        SlotWidth-1:0]                      ready_slot;
  logic                                                           head_valid;
  logic                                                           head_valid_next;
  logic              [  VecRowAddrWidth-1:0]                      head_row;
  logic                                                           retire;
  logic              [       PEND_DEPTH-1:0]                      slot_valid;

  gmb_vec_diag_req_t                                              slot_req_q       [PEND_DEPTH];
  source_e                                                        slot_source_q    [PEND_DEPTH];
  gmb_vec_diag_row_t                                              slot_row_q       [PEND_DEPTH];

  logic              [        SlotWidth-1:0]                      next_head_slot;
  gmb_vec_diag_op_e                                               next_head_op;
  source_e                                                        next_head_source;
  gmb_vec_diag_row_t                                              next_head_data;
  gmb_vec_diag_op_e                                               head_op_q;
  logic                                                           ctl_answer_q;
  source_e                                                        head_source_q;
  gmb_vec_diag_row_t                                              head_data_q;

  logic                                                           ctl_grant;
  logic                                                           upd_grant;
  logic                                                           clr_grant;
  logic                                                           ram_free;
  logic                                                           head_answer;
  logic                                                           head_write;
  logic                                                           ram_en;
  logic                                                           ram_we;
  logic              [  VecRowAddrWidth-1:0]                      ram_addr;
  logic              [         RowWidth-1:0]                      ram_rdata;

  logic                                                           mat_rd_q;
  logic              [  VecRowAddrWidth-1:0]                      mat_row_q;
  logic                                                           rmw_valid_s1;
  logic              [        SlotWidth-1:0]                      rmw_slot_s1;
  gmb_vec_diag_req_t                                              read_req;
  gmb_vec_diag_req_t                                              rmw_req_s1;
  gmb_vec_diag_row_t                                              rmw_row_s1;
  part_t                                                          rmw_d_re;
  part_t                                                          rmw_d_im;
  logic                                                           rmw_valid_s2;
  logic                                                           rmw_change_s2;
  part_t                                                          rmw_d_re_s2;
  part_t                                                          rmw_d_im_s2;

  logic                                                           recip_valid;
  logic                                                           recip_change;
  logic                                                           recip_r_valid;
  logic              [ VecRecipExpWidth-1:0]                      recip_r_exp;
  logic signed       [VecRecipPartWidth-1:0]                      recip_r_re;
  logic signed       [VecRecipPartWidth-1:0]                      recip_r_im;


  // Acceptance, APB first, then update, then clear. A waiting window request
  // holds the other sources back, so that nothing new queues ahead of it and
  // the window access stays within its bound.
  assign query_row[SourceCtl] = ctl_diag_req.row;
  assign query_row[SourceUpd] = upd_diag_req.row;
  assign query_row[SourceClr] = clr_diag_req_row;

  assign ctl_grant = accept_enable && !pend_full && ctl_diag_req_valid && !query_hit[SourceCtl];
  assign upd_grant = accept_enable && !pend_full && upd_diag_req_valid && !query_hit[SourceUpd]
      && !ctl_diag_req_valid;
  assign clr_grant = accept_enable && !pend_full && clr_diag_req_valid && !query_hit[SourceClr]
      && !ctl_diag_req_valid && !upd_grant;

  assign diag_ctl_req_ready = ctl_grant;
  assign diag_upd_req_ready = upd_grant;
  assign diag_clr_req_ready = clr_grant;
  assign accept_valid = ctl_grant || upd_grant || clr_grant;

  always_comb begin
    accept_req    = ctl_diag_req;
    accept_source = FROM_CTL;
    if (upd_grant) begin
      accept_req    = upd_diag_req;
      accept_source = FROM_UPD;
    end else if (clr_grant) begin
      accept_req     = '0;
      accept_req.op  = DIAG_OP_CLEAR;
      accept_req.row = clr_diag_req_row;
      accept_source  = FROM_CLR;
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
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (accept_valid && accept_slot == SlotWidth'(slot)) begin
        slot_req_q[slot]    <= accept_req;
        slot_source_q[slot] <= accept_source;
      end
    end
  end

  // Request of the slot being read, picked by compare since the depth is not
  // a power of two. It is registered beside the read, so the new D starts
  // from flops and not from a slot decode.
  always_comb begin
    read_req = '0;
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (read_slot == SlotWidth'(slot)) begin
        read_req = slot_req_q[slot];
      end
    end
  end

  // Copies of the head slot of the next cycle
  // The pending list names that slot: the head, or the next one when the
  // head retires. A slot is written while it is the head only when its
  // reciprocal lands, which is also the cycle it becomes ready, so that write
  // is merged here.
  always_comb begin
    next_head_op     = DIAG_OP_READ;
    next_head_source = FROM_CTL;
    next_head_data   = '0;
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (next_head_slot == SlotWidth'(slot)) begin
        next_head_op     = slot_req_q[slot].op;
        next_head_source = slot_source_q[slot];
        next_head_data   = slot_row_q[slot];
      end
    end
    if (recip_valid && recip_change && ready_slot == next_head_slot) begin
      next_head_data.r_valid = recip_r_valid;
      next_head_data.r_exp   = recip_r_exp;
      next_head_data.r_re    = recip_r_re;
      next_head_data.r_im    = recip_r_im;
    end
  end

  // A window answer due at the head, kept apart from the RAM schedule so
  // that prdata does not wait behind the write select's fan-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_answer_q <= 1'b0;
    end else begin
      ctl_answer_q <= head_valid_next && next_head_source == FROM_CTL;
    end
  end

  always_ff @(posedge clk) begin
    head_op_q     <= next_head_op;
    head_source_q <= next_head_source;
    head_data_q   <= next_head_data;
  end

  always_comb begin
    diag_clr_busy = 1'b0;
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (slot_valid[slot] && slot_source_q[slot] == FROM_CLR) begin
        diag_clr_busy = 1'b1;
      end
    end
  end

  // RAM port, matrix first, then the head write, then the next read. The
  // matrix read is registered first to keep the port off the macro pins, and
  // its data leaves straight from the RAM in the cycle after.
  assign ram_free = !mat_rd_q;
  assign head_answer = head_valid && head_op_q == DIAG_OP_READ;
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
      .WIDTH(RowWidth)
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
      mat_rd_q     <= mat_diag_rd_valid;
      rmw_valid_s1 <= read_issue;
      rmw_valid_s2 <= rmw_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      rmw_slot_s1 <= read_slot;
      rmw_req_s1  <= read_req;
    end
    if (mat_diag_rd_valid) begin
      mat_row_q <= mat_diag_rd_row;
    end
  end

  // The new D is formed straight from the RAM output, to keep the window
  // access short. It is one add after the read data mux.
  assign rmw_row_s1 = ram_rdata;

  // New D
  // The add follows the RAM's read mux in the same cycle, so it is a carry
  // select. The high half is formed for either carry out of the low half.
  function automatic part_t sat_add(input part_t value,
                                    input logic signed [VecDiagDeltaWidth-1:0] delta);
    localparam int unsigned LowWidth = SumWidth / 2;
    localparam int unsigned HighWidth = SumWidth - LowWidth;
    localparam logic signed [SumWidth-1:0] PartMax = SumWidth'(2 ** (VecDiagPartWidth - 1) - 1);
    localparam logic signed [SumWidth-1:0] PartMin = -(SumWidth'(2 ** (VecDiagPartWidth - 1)));
    logic        [ SumWidth-1:0] first;
    logic        [ SumWidth-1:0] second;
    logic        [   LowWidth:0] low;
    logic        [HighWidth-1:0] high;
    logic        [HighWidth-1:0] high_carry;
    logic signed [ SumWidth-1:0] sum;

    first = SumWidth'(value);
    second = SumWidth'(delta);
    low = {1'b0, first[LowWidth-1:0]} + {1'b0, second[LowWidth-1:0]};
    high = first[SumWidth-1:LowWidth] + second[SumWidth-1:LowWidth];
    high_carry = first[SumWidth-1:LowWidth] + second[SumWidth-1:LowWidth] + 1'b1;
    sum = {low[LowWidth] ? high_carry : high, low[LowWidth-1:0]};
    if (sum > PartMax) begin
      return part_t'(PartMax);
    end
    if (sum < PartMin) begin
      return part_t'(PartMin);
    end
    return part_t'(sum);
  endfunction

  always_comb begin
    rmw_d_re = rmw_row_s1.d_re;
    rmw_d_im = rmw_row_s1.d_im;
    unique case (rmw_req_s1.op)
      DIAG_OP_WRITE: begin
        rmw_d_re = rmw_req_s1.re[VecDiagPartWidth-1:0];
        rmw_d_im = rmw_req_s1.im[VecDiagPartWidth-1:0];
      end
      DIAG_OP_ADD: begin
        rmw_d_re = sat_add(rmw_row_s1.d_re, rmw_req_s1.re);
        rmw_d_im = sat_add(rmw_row_s1.d_im, rmw_req_s1.im);
      end
      DIAG_OP_CLEAR: begin
        rmw_d_re = '0;
        rmw_d_im = '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rmw_valid_s1) begin
      rmw_d_re_s2   <= rmw_d_re;
      rmw_d_im_s2   <= rmw_d_im;
      rmw_change_s2 <= rmw_req_s1.op != DIAG_OP_READ;
    end
  end

  // Reads ride the reciprocal pipeline too, so rows become ready in read
  // order and one ready pointer serves every operation.
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (rmw_valid_s1 && rmw_slot_s1 == SlotWidth'(slot)) begin
        slot_row_q[slot]      <= rmw_row_s1;
        slot_row_q[slot].d_re <= rmw_d_re;
        slot_row_q[slot].d_im <= rmw_d_im;
      end else if (recip_valid && recip_change && ready_slot == SlotWidth'(slot)) begin
        slot_row_q[slot].r_valid <= recip_r_valid;
        slot_row_q[slot].r_exp   <= recip_r_exp;
        slot_row_q[slot].r_re    <= recip_r_re;
        slot_row_q[slot].r_im    <= recip_r_im;
      end
    end
  end

  gmb_vec_recip #(
      .TAG_WIDTH(1)
  ) u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rmw_valid_s2),
      .in_tag     (rmw_change_s2),
      .in_re      (rmw_d_re_s2),
      .in_im      (rmw_d_im_s2),
      .out_valid  (recip_valid),
      .out_tag    (recip_change),
      .out_r_valid(recip_r_valid),
      .out_r_exp  (recip_r_exp),
      .out_r_re   (recip_r_re),
      .out_r_im   (recip_r_im)
  );

  // The row address of a change is taken from the pending list
  logic unused_row;
  assign unused_row = ^rmw_req_s1.row;

  assign ready_mark = recip_valid;

  // Answers, in the cycle the row is written or, for a read, retires, from
  // the head copies
  assign diag_mat_rd_data = ram_rdata;
  assign diag_ctl_rsp_valid = ctl_answer_q && (head_op_q == DIAG_OP_READ || ram_free);
  assign diag_upd_rsp_valid = retire && head_source_q == FROM_UPD;
  assign diag_ctl_rsp_row = head_data_q;
  assign diag_upd_rsp_row = head_data_q;

endmodule
