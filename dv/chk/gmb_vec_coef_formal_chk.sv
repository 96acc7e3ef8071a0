// Proof properties of the coefficient row store, as concurrent assertions

module gmb_vec_coef_formal_chk
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned PEND_DEPTH = 4,
    localparam int unsigned SlotWidth  = (PEND_DEPTH > 1) ? $clog2(PEND_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                              accept_valid,
    input logic              [SlotWidth-1:0] accept_slot,
    input gmb_vec_coef_req_t                 accept_req,

    input logic                       retire,
    input logic                       head_write,
    input logic [      SlotWidth-1:0] head_slot,
    input logic [VecRowAddrWidth-1:0] head_row,
    input logic [    VecRowWidth-1:0] head_row_data,

    input logic                   coef_ctl_rsp_valid,
    input logic [VecRowWidth-1:0] coef_ctl_rsp_row
);

  typedef logic signed [VecCoefWidth-1:0] part_t;
  typedef logic [VecRowWidth-1:0] row_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic part_t ref_sub(input part_t value,
                                    input logic signed [VecDeltaWidth-1:0] delta);
    logic signed [VecDeltaWidth+1:0] difference;
    difference = (VecDeltaWidth + 2)'(value) - (VecDeltaWidth + 2)'(delta);
    if (difference > 32767) begin
      return 16'sh7fff;
    end else if (difference < -32768) begin
      return 16'sh8000;
    end
    return part_t'(difference);
  endfunction

  function automatic row_t ref_apply(input row_t row, input gmb_vec_coef_op_e op,
                                     input logic [VecTerms-1:0] term_en,
                                     input logic [VecTerms-1:0][VecDeltaWidth*2-1:0] data);
    row_t result;
    result = row;
    for (int unsigned term = 0; term < VecTerms; term++) begin
      gmb_vec_delta_t delta;
      part_t re;
      part_t im;
      delta = data[term];
      re = row[32*term+:16];
      im = row[32*term+16+:16];
      if (term_en[term]) begin
        case (op)
          COEF_OP_WRITE: begin
            re = delta.re[15:0];
            im = delta.im[15:0];
          end
          COEF_OP_SUB: begin
            re = ref_sub(re, delta.re);
            im = ref_sub(im, delta.im);
          end
          COEF_OP_CLEAR: begin
            re = '0;
            im = '0;
          end
          default: ;
        endcase
      end
      result[32*term+:32] = {im, re};
    end
    return result;
  endfunction

  // Row values as the acceptance order leaves them
  // The RAM starts unknown, so a row is learned from its first write and
  // checked from then on.
  row_t                  shadow_q       [   VecRows];
  logic [   VecRows-1:0] shadow_known_q;
  row_t                  slot_expect_q  [PEND_DEPTH];
  logic [PEND_DEPTH-1:0] slot_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_known_q <= '0;
    end else begin
      if (accept_valid) begin
        slot_known_q[accept_slot] <= shadow_known_q[accept_req.row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      slot_expect_q[accept_slot] <= ref_apply(
          shadow_q[accept_req.row], accept_req.op, accept_req.term_en, accept_req.data
      );
      shadow_q[accept_req.row] <= ref_apply(
          shadow_q[accept_req.row], accept_req.op, accept_req.term_en, accept_req.data
      );
    end
    if (head_write && !slot_known_q[head_slot]) begin
      shadow_q[head_row] <= head_row_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned row = 0; row < VecRows; row++) begin
        shadow_known_q[row] <= 1'b0;
      end
    end else if (head_write && !(accept_valid && accept_req.row == head_row)) begin
      shadow_known_q[head_row] <= 1'b1;
    end
  end

  // Writes and answers
  a_coef_row_written :
  assert property (head_write && slot_known_q[head_slot] |->
      head_row_data == slot_expect_q[head_slot]);

  a_coef_answer :
  assert property (coef_ctl_rsp_valid && slot_known_q[head_slot] |->
      coef_ctl_rsp_row == slot_expect_q[head_slot]);

  a_coef_answer_retires :
  assert property (coef_ctl_rsp_valid |-> retire);

endmodule

bind gmb_vec_coef_store gmb_vec_coef_formal_chk #(
    .PEND_DEPTH(PEND_DEPTH)
) u_gmb_vec_coef_formal_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .accept_valid      (accept_valid),
    .accept_slot       (accept_slot),
    .accept_req        (accept_req),
    .retire            (retire),
    .head_write        (head_write),
    .head_slot         (u_pend.head_q),
    .head_row          (head_row),
    .head_row_data     (head_data_q),
    .coef_ctl_rsp_valid(coef_ctl_rsp_valid),
    .coef_ctl_rsp_row  (coef_ctl_rsp_row)
);
