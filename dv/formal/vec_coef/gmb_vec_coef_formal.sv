// Proof harness for the coefficient row store on two rows

module gmb_vec_coef_formal
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned PEND_DEPTH  = 2,
    parameter  int unsigned ROWS        = 2,
    localparam int unsigned ExpectDepth = PEND_DEPTH + 1,
    localparam int unsigned ExpectWidth = $clog2(ExpectDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                       mat_coef_rd_valid,
    input logic [VecRowAddrWidth-1:0] mat_coef_rd_row,

    input logic              upd_coef_req_valid,
    input gmb_vec_coef_req_t upd_coef_req,

    input logic              ctl_coef_req_valid,
    input gmb_vec_coef_req_t ctl_coef_req,

    input logic                       clr_coef_req_valid,
    input logic [VecRowAddrWidth-1:0] clr_coef_req_row,
    input logic [       VecTerms-1:0] clr_coef_req_term_en
);

  typedef logic signed [VecCoefWidth-1:0] part_t;
  typedef logic [VecRowWidth-1:0] row_t;

  logic coef_upd_req_ready;
  logic coef_ctl_req_ready;
  logic coef_ctl_rsp_valid;
  row_t coef_ctl_rsp_row;
  logic coef_clr_req_ready;
  logic coef_clr_busy;
  row_t coef_mat_rd_data;
  logic accept_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  gmb_vec_coef_store #(
      .PEND_DEPTH(PEND_DEPTH)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .accept_enable       (accept_enable_q),
      .mat_coef_rd_valid   (mat_coef_rd_valid),
      .mat_coef_rd_row     (mat_coef_rd_row),
      .coef_mat_rd_data    (coef_mat_rd_data),
      .upd_coef_req_valid  (upd_coef_req_valid),
      .coef_upd_req_ready  (coef_upd_req_ready),
      .upd_coef_req        (upd_coef_req),
      .ctl_coef_req_valid  (ctl_coef_req_valid),
      .coef_ctl_req_ready  (coef_ctl_req_ready),
      .ctl_coef_req        (ctl_coef_req),
      .coef_ctl_rsp_valid  (coef_ctl_rsp_valid),
      .coef_ctl_rsp_row    (coef_ctl_rsp_row),
      .clr_coef_req_valid  (clr_coef_req_valid),
      .coef_clr_req_ready  (coef_clr_req_ready),
      .clr_coef_req_row    (clr_coef_req_row),
      .clr_coef_req_term_en(clr_coef_req_term_en),
      .coef_clr_busy       (coef_clr_busy)
  );

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // Row RAM of the few rows in use
  // The wrapper is a cut point, so we give its read data the RAM's behavior here.
  row_t [ROWS-1:0] ram_row_q;
  row_t            ram_rdata_q;

  always_ff @(posedge clk) begin
    if (u_store.ram_en && u_store.ram_we) begin
      ram_row_q[u_store.ram_addr[0]] <= u_store.head_data_q;
    end
    if (u_store.ram_en && !u_store.ram_we) begin
      ram_rdata_q <= ram_row_q[u_store.ram_addr[0]];
    end
  end

  always_comb begin
    assume (u_store.ram_rdata == ram_rdata_q);
    if (u_store.ram_en) begin
      assume (32'(u_store.ram_addr) < ROWS);
    end
  end

  // Sources: rows in range, requests held until taken, no transfer in reset
  logic                                    mat_rd_q;
  logic                                    ctl_wait_q;
  logic                                    upd_wait_q;
  logic                                    clr_wait_q;
  gmb_vec_coef_req_t                       ctl_req_q;
  gmb_vec_coef_req_t                       upd_req_q;
  logic              [VecRowAddrWidth-1:0] clr_row_q;
  logic              [       VecTerms-1:0] clr_term_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_rd_q   <= 1'b0;
      ctl_wait_q <= 1'b0;
      upd_wait_q <= 1'b0;
      clr_wait_q <= 1'b0;
    end else begin
      mat_rd_q   <= mat_coef_rd_valid;
      ctl_wait_q <= ctl_coef_req_valid && !coef_ctl_req_ready;
      upd_wait_q <= upd_coef_req_valid && !coef_upd_req_ready;
      clr_wait_q <= clr_coef_req_valid && !coef_clr_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    ctl_req_q     <= ctl_coef_req;
    upd_req_q     <= upd_coef_req;
    clr_row_q     <= clr_coef_req_row;
    clr_term_en_q <= clr_coef_req_term_en;
  end

  always_comb begin
    assume (32'(mat_coef_rd_row) < ROWS);
    assume (32'(ctl_coef_req.row) < ROWS);
    assume (32'(upd_coef_req.row) < ROWS);
    assume (32'(clr_coef_req_row) < ROWS);
    assume (upd_coef_req.op != COEF_OP_READ);
    if (mat_coef_rd_valid) begin
      assume (!mat_rd_q);
    end
    if (!rst_n) begin
      assume (!mat_coef_rd_valid && !ctl_coef_req_valid && !upd_coef_req_valid
              && !clr_coef_req_valid);
    end
    if (ctl_wait_q) begin
      assume (ctl_coef_req_valid && ctl_coef_req == ctl_req_q);
    end
    if (upd_wait_q) begin
      assume (upd_coef_req_valid && upd_coef_req == upd_req_q);
    end
    if (clr_wait_q) begin
      assume (clr_coef_req_valid && clr_coef_req_row == clr_row_q
              && clr_coef_req_term_en == clr_term_en_q);
    end
  end

  // Reference row change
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

  function automatic row_t ref_apply(input row_t row, input gmb_vec_coef_req_t req);
    row_t result;
    result = row;
    for (int unsigned term = 0; term < VecTerms; term++) begin
      gmb_vec_delta_t delta;
      part_t re;
      part_t im;
      delta = req.data[term];
      re = row[32*term+:16];
      im = row[32*term+16+:16];
      if (req.term_en[term]) begin
        case (req.op)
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

  // Shadow rows, changed at acceptance
  gmb_vec_coef_req_t            accept_req;
  logic                         accept;
  row_t                         accept_row;
  row_t              [ROWS-1:0] shadow_q;

  assign accept = coef_ctl_req_ready || coef_upd_req_ready || coef_clr_req_ready;

  always_comb begin
    accept_req = ctl_coef_req;
    if (coef_upd_req_ready) begin
      accept_req = upd_coef_req;
    end else if (coef_clr_req_ready) begin
      accept_req         = '0;
      accept_req.op      = COEF_OP_CLEAR;
      accept_req.row     = clr_coef_req_row;
      accept_req.term_en = clr_coef_req_term_en;
    end
    accept_row = ref_apply(shadow_q[accept_req.row[0]], accept_req);
  end

  // The RAM holds no reset, so the shadow starts from it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= ram_row_q;
    end else if (accept) begin
      shadow_q[accept_req.row[0]] <= accept_row;
    end
  end

  // Window answers owed, oldest first
  row_t [ExpectDepth-1:0] expect_row_q;
  logic [ExpectWidth-1:0] expect_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_fill_q <= '0;
    end else begin
      expect_fill_q <= expect_fill_q + ExpectWidth'(coef_ctl_req_ready)
          - ExpectWidth'(coef_ctl_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    row_t [ExpectDepth-1:0] rows;
    logic [ExpectWidth-1:0] fill;
    rows = expect_row_q;
    fill = expect_fill_q;
    if (coef_ctl_rsp_valid) begin
      for (int unsigned index = 0; index + 1 < ExpectDepth; index++) begin
        rows[index] = rows[index+1];
      end
      fill = fill - 1'b1;
    end
    if (coef_ctl_req_ready) begin
      rows[fill] = accept_row;
    end
    expect_row_q <= rows;
  end

  // Rows with a change in flight
  logic [ROWS-1:0] row_pending;

  always_comb begin
    row_pending = '0;
    for (int unsigned slot = 0; slot < PEND_DEPTH; slot++) begin
      if (u_store.u_pend.valid_q[slot]) begin
        row_pending[u_store.u_pend.row_q[slot][0]] = 1'b1;
      end
    end
  end

  // Row before each pending change
  row_t [PEND_DEPTH-1:0] prior_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      prior_q[u_store.accept_slot] <= shadow_q[accept_req.row[0]];
    end
  end

  // Pending list invariants for the induction, written for two slots
  logic [1:0] valid;
  logic [1:0] read_done;
  logic [1:0] ready;
  logic       head;
  logic [1:0] read_count;
  logic [1:0] ready_count;
  logic [1:0] ctl_count;
  row_t [1:0] slot_expect;
  logic [1:0] in_flight;

  assign valid = u_store.u_pend.valid_q;
  assign read_done = u_store.u_pend.read_done_q & valid;
  assign ready = u_store.u_pend.ready_q & valid;
  assign head = u_store.u_pend.head_q;
  assign read_count = 2'(read_done[0]) + 2'(read_done[1]);
  assign ready_count = 2'(ready[0]) + 2'(ready[1]);
  assign ctl_count = 2'(valid[0] && u_store.slot_source_q[0] == 2'd0)
      + 2'(valid[1] && u_store.slot_source_q[1] == 2'd0);
  assign in_flight = 2'(u_store.rmw_valid_s1) + 2'(u_store.rmw_valid_s2);

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_expect[slot] = ref_apply(prior_q[slot], u_store.slot_req_q[slot]);
    end
  end

  always_comb begin
    if (rst_n && !first_cycle_q) begin
      // Slots in a ring from the head
      if (valid == 2'b00) begin
        assert (u_store.u_pend.tail_q == head);
      end
      if (valid == 2'b11) begin
        assert (u_store.u_pend.tail_q == head);
      end
      if (valid != 2'b00 && valid != 2'b11) begin
        assert (valid[head] && u_store.u_pend.tail_q == !head);
      end
      assert (!read_done[!head] || read_done[head]);
      assert (!ready[!head] || ready[head]);
      assert ((ready & ~read_done) == 2'b00);
      assert (u_store.u_pend.read_ptr_q == (head ^ read_count[0]));
      assert (u_store.u_pend.ready_ptr_q == (head ^ ready_count[0]));
      assert (in_flight == read_count - ready_count);

      // Head copies, loaded a cycle ahead
      assert (u_store.u_pend.head_valid_q == ready[head]);
      assert (u_store.ctl_answer_q == (ready[head] && u_store.slot_source_q[head] == 2'd0));
      if (ready[head]) begin
        assert (u_store.head_op_q == u_store.slot_req_q[head].op);
        assert (u_store.head_data_q == u_store.slot_row_q[head]);
      end
      if (u_store.rmw_valid_s2) begin
        assert (!ready[u_store.u_pend.ready_ptr_q] && read_done[u_store.u_pend.ready_ptr_q]);
        assert (u_store.rmw_row_s2 == prior_q[u_store.u_pend.ready_ptr_q]);
        assert (u_store.rmw_req_s2 == u_store.slot_req_q[u_store.u_pend.ready_ptr_q]);
      end
      if (u_store.rmw_valid_s1) begin
        assert (u_store.rmw_slot_s1 == (u_store.u_pend.ready_ptr_q ^ u_store.rmw_valid_s2));
        assert (ram_rdata_q == prior_q[u_store.rmw_slot_s1]);
      end

      // Rows of the slots
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (valid[slot]) begin
          assert (32'(u_store.u_pend.row_q[slot]) < ROWS);
          assert (u_store.slot_req_q[slot].row == u_store.u_pend.row_q[slot]);
          assert (ram_row_q[u_store.u_pend.row_q[slot][0]] == prior_q[slot]);
          assert (shadow_q[u_store.u_pend.row_q[slot][0]] == slot_expect[slot]);
          if (ready[slot]) begin
            assert (u_store.slot_row_q[slot] == slot_expect[slot]);
          end
        end
      end
      if (valid == 2'b11) begin
        assert (u_store.u_pend.row_q[0] != u_store.u_pend.row_q[1]);
      end

      // Window answers owed
      assert (expect_fill_q == ExpectWidth'(ctl_count));
      if (ctl_count == 2'd2) begin
        assert (expect_row_q[0] == slot_expect[head] && expect_row_q[1] == slot_expect[!head]);
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (ctl_count == 2'd1 && valid[slot] && u_store.slot_source_q[slot] == 2'd0) begin
          assert (expect_row_q[0] == slot_expect[slot]);
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (!row_pending[row]) begin
          assert (ram_row_q[row] == shadow_q[row]);
        end
      end
      if (coef_ctl_rsp_valid) begin
        assert (expect_fill_q != '0);
        assert (coef_ctl_rsp_row == expect_row_q[0]);
      end
    end
  end

endmodule
