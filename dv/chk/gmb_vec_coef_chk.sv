// Checker for gmb_vec_coef

module gmb_vec_coef_chk
  import gmb_vec_pkg::*;
#(
    parameter bit UPSTREAM = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                    mat_coef_rd_valid,
    input logic              [VecRowAddrWidth-1:0] mat_coef_rd_row,
    input logic                                    upd_coef_req_valid,
    input logic                                    coef_upd_req_ready,
    input gmb_vec_coef_req_t                       upd_coef_req,
    input logic                                    ctl_coef_req_valid,
    input logic                                    coef_ctl_req_ready,
    input gmb_vec_coef_req_t                       ctl_coef_req,
    input logic                                    coef_ctl_rsp_valid,
    input logic                                    ctl_coef_clear_valid,
    input gmb_vec_clear_t                          ctl_coef_clear,
    input gmb_vec_mask_t                           coef_ctl_clear_busy,
    input logic                                    coef_ctl_clear_done,
    input logic                                    mat_diag_rd_valid,
    input logic              [VecRowAddrWidth-1:0] mat_diag_rd_row,
    input logic                                    upd_diag_req_valid,
    input logic                                    diag_upd_req_ready,
    input gmb_vec_diag_req_t                       upd_diag_req,
    input logic                                    diag_upd_rsp_valid,
    input logic                                    ctl_diag_req_valid,
    input logic                                    diag_ctl_req_ready,
    input gmb_vec_diag_req_t                       ctl_diag_req,
    input logic                                    diag_ctl_rsp_valid,

    // Coefficient store
    input logic                       coef_clear_grant,
    input logic                       coef_ram_en,
    input logic                       coef_ram_we,
    input logic [VecRowAddrWidth-1:0] coef_ram_addr,
    input logic                       coef_clear_busy,

    // Clear engine
    input logic clear_running,
    input logic diag_clear_busy
);

  localparam int unsigned CoefDepth = 4;
  localparam int unsigned DiagDepth = 9;
  localparam int unsigned StampWidth = 16;
  localparam int unsigned OwedWidth = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Requests hold while they wait
  a_ctl_coef_req_held :
  assert property (rst_n && ctl_coef_req_valid && !coef_ctl_req_ready
                   |=> ctl_coef_req_valid && $stable(
      ctl_coef_req
  ));

  a_upd_coef_req_held :
  assert property (rst_n && upd_coef_req_valid && !coef_upd_req_ready
                   |=> upd_coef_req_valid && $stable(
      upd_coef_req
  ));

  // Readies only answer a request, and never in reset
  a_coef_ready_needs_valid :
  assert property ((coef_ctl_req_ready |-> ctl_coef_req_valid)
                   and (coef_upd_req_ready |-> upd_coef_req_valid));

  // Judged from the second edge of a reset, because from a random start the
  // synchronized reset can be low from time 0 and only act at the first edge
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n ##1 !rst_n |-> !coef_ctl_req_ready && !coef_upd_req_ready && !diag_ctl_req_ready
                   && !diag_upd_req_ready && !coef_clear_grant);

  // At most one acceptance per cycle
  a_coef_one_accept :
  assert property ($onehot0(
      {
        ctl_coef_req_valid && coef_ctl_req_ready,
        upd_coef_req_valid && coef_upd_req_ready,
        coef_clear_grant
      }
  ));

  // Matrix reads go to the RAM in the next cycle, whatever else waits
  a_coef_matrix_first :
  assert property (rst_n && mat_coef_rd_valid
                   |=> coef_ram_en && !coef_ram_we && coef_ram_addr == $past(
      mat_coef_rd_row
  ));

  // Pending list: no two entries on one row, and retirement in acceptance order
  logic [        CoefDepth-1:0]                      coef_slot_valid;
  logic [        CoefDepth-1:0][VecRowAddrWidth-1:0] coef_slot_row;
  logic                                              coef_accept;
  logic [$clog2(CoefDepth)-1:0]                      coef_accept_slot;
  logic                                              coef_retire;
  logic [$clog2(CoefDepth)-1:0]                      coef_head_slot;
  logic                                              coef_retire_ctl;
  logic                                              coef_row_clash;

  assign coef_slot_valid  = u_store.u_pend.valid_q;
  assign coef_slot_row    = u_store.u_pend.row_q;
  assign coef_accept      = u_store.accept_valid;
  assign coef_accept_slot = u_store.accept_slot;
  assign coef_retire      = u_store.retire;
  assign coef_head_slot   = u_store.u_pend.head_q;
  assign coef_retire_ctl  = u_store.retire && u_store.slot_source_q[u_store.u_pend.head_q] == 2'd0;

  always_comb begin
    coef_row_clash = 1'b0;
    for (int unsigned first = 0; first < CoefDepth; first++) begin
      for (int unsigned second = first + 1; second < CoefDepth; second++) begin
        if (coef_slot_valid[first] && coef_slot_valid[second]
            && coef_slot_row[first] == coef_slot_row[second]) begin
          coef_row_clash = 1'b1;
        end
      end
    end
  end

  a_coef_rows_distinct :
  assert property (!coef_row_clash);

  a_coef_accept_free_slot :
  assert property (coef_accept |-> !coef_slot_valid[coef_accept_slot]);

  a_coef_retire_valid_slot :
  assert property (coef_retire |-> coef_slot_valid[coef_head_slot]);

  // The head's valid flag, operation, source and row are flops loaded a
  // cycle ahead, and must match the slot they stand for
  a_coef_head_valid :
  assert property (u_store.head_valid == (coef_slot_valid[coef_head_slot]
                                          && u_store.u_pend.ready_q[coef_head_slot]));

  a_coef_answer_flag :
  assert property (u_store.ctl_answer_q == (u_store.head_valid
                                            && u_store.slot_source_q[coef_head_slot] == 2'd0));

  a_coef_head_copy :
  assert property (u_store.head_valid
                   |-> u_store.head_op_q == u_store.slot_req_q[coef_head_slot].op
                   && u_store.head_data_q == u_store.slot_row_q[coef_head_slot]);

  logic [StampWidth-1:0] coef_accept_count_q;
  logic [StampWidth-1:0] coef_retire_count_q;
  logic [StampWidth-1:0] coef_stamp_q        [CoefDepth];
  logic [ OwedWidth-1:0] coef_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_accept_count_q <= '0;
      coef_retire_count_q <= '0;
      coef_owed_q         <= '0;
    end else begin
      if (coef_accept) begin
        coef_accept_count_q <= coef_accept_count_q + 1'b1;
      end
      if (coef_retire) begin
        coef_retire_count_q <= coef_retire_count_q + 1'b1;
      end
      coef_owed_q <= coef_owed_q + OwedWidth'(ctl_coef_req_valid && coef_ctl_req_ready)
          - OwedWidth'(coef_ctl_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (coef_accept) begin
      coef_stamp_q[coef_accept_slot] <= coef_accept_count_q;
    end
  end

  a_coef_retire_in_order :
  assert property (coef_retire |-> coef_stamp_q[coef_head_slot] == coef_retire_count_q);

  // Each window request is answered once, as it retires
  a_coef_answer_owed :
  assert property (coef_ctl_rsp_valid |-> coef_owed_q != '0);

  a_coef_answer_at_retire :
  assert property (coef_retire_ctl |-> coef_ctl_rsp_valid);

  a_coef_answer_only_at_retire :
  assert property (coef_ctl_rsp_valid |-> coef_retire_ctl);

  // Clear busy from the command until done
  a_clear_busy_while_running :
  assert property (clear_running |-> coef_ctl_clear_busy == (u_clear.command_q.all ? '1 :
                                                              u_clear.command_q.lines));

  a_clear_idle_quiet :
  assert property (!clear_running |-> coef_ctl_clear_busy == '0);

  a_clear_starts :
  assert property (rst_n && ctl_coef_clear_valid && !clear_running |=> clear_running);

  a_clear_ends_with_done :
  assert property (rst_n && clear_running |=> clear_running || coef_ctl_clear_done);

  a_clear_done_after_run :
  assert property (coef_ctl_clear_done |-> $past(clear_running) && !clear_running);

  a_clear_done_drained :
  assert property (coef_ctl_clear_done |-> !coef_clear_busy && !diag_clear_busy);

  c_clear_done :
  cover property (coef_ctl_clear_done);

  c_coef_list_full :
  cover property (coef_slot_valid == '1);

  // Direct-path store
  if (UPSTREAM) begin : g_diag_checks
    logic [        DiagDepth-1:0]                      diag_slot_valid;
    logic [        DiagDepth-1:0][VecRowAddrWidth-1:0] diag_slot_row;
    logic                                              diag_accept;
    logic [$clog2(DiagDepth)-1:0]                      diag_accept_slot;
    logic                                              diag_retire;
    logic [$clog2(DiagDepth)-1:0]                      diag_head_slot;
    logic                                              diag_clear_grant;
    logic                                              diag_retire_ctl;
    logic                                              diag_retire_upd;
    logic                                              diag_row_clash;
    logic [       StampWidth-1:0]                      diag_accept_count_q;
    logic [       StampWidth-1:0]                      diag_retire_count_q;
    logic [       StampWidth-1:0]                      diag_stamp_q        [DiagDepth];

    assign diag_slot_valid = g_diag.u_diag.u_pend.valid_q;
    assign diag_slot_row = g_diag.u_diag.u_pend.row_q;
    assign diag_accept = g_diag.u_diag.accept_valid;
    assign diag_accept_slot = g_diag.u_diag.accept_slot;
    assign diag_retire = g_diag.u_diag.retire;
    assign diag_head_slot = g_diag.u_diag.u_pend.head_q;
    assign diag_clear_grant = g_diag.u_diag.clr_grant;
    assign diag_retire_ctl  = diag_retire
        && g_diag.u_diag.slot_source_q[g_diag.u_diag.u_pend.head_q] == 2'd0;
    assign diag_retire_upd  = diag_retire
        && g_diag.u_diag.slot_source_q[g_diag.u_diag.u_pend.head_q] == 2'd1;

    a_ctl_diag_req_held :
    assert property (rst_n && ctl_diag_req_valid && !diag_ctl_req_ready
                     |=> ctl_diag_req_valid && $stable(
        ctl_diag_req
    ));

    a_upd_diag_req_held :
    assert property (rst_n && upd_diag_req_valid && !diag_upd_req_ready
                     |=> upd_diag_req_valid && $stable(
        upd_diag_req
    ));

    a_diag_one_accept :
    assert property ($onehot0(
        {
          ctl_diag_req_valid && diag_ctl_req_ready,
          upd_diag_req_valid && diag_upd_req_ready,
          diag_clear_grant
        }
    ));

    a_diag_matrix_first :
    assert property (rst_n && mat_diag_rd_valid |=> g_diag.u_diag.ram_en && !g_diag.u_diag.ram_we
                     && g_diag.u_diag.ram_addr == $past(
        mat_diag_rd_row
    ));

    always_comb begin
      diag_row_clash = 1'b0;
      for (int unsigned first = 0; first < DiagDepth; first++) begin
        for (int unsigned second = first + 1; second < DiagDepth; second++) begin
          if (diag_slot_valid[first] && diag_slot_valid[second]
              && diag_slot_row[first] == diag_slot_row[second]) begin
            diag_row_clash = 1'b1;
          end
        end
      end
    end

    a_diag_rows_distinct :
    assert property (!diag_row_clash);

    // The head's valid flag, operation, source and row are flops loaded a
    // cycle ahead, and must match the slot they stand for
    a_diag_head_valid :
    assert property (g_diag.u_diag.head_valid == (diag_slot_valid[diag_head_slot]
                                                  && g_diag.u_diag.u_pend.ready_q[diag_head_slot]));

    a_diag_answer_flag :
    assert property (g_diag.u_diag.ctl_answer_q
                     == (g_diag.u_diag.head_valid && g_diag.u_diag.head_source_q == 2'd0));

    a_diag_head_copy :
    assert property (g_diag.u_diag.head_valid
                     |-> g_diag.u_diag.head_op_q == g_diag.u_diag.slot_req_q[diag_head_slot].op
                     && g_diag.u_diag.head_source_q == g_diag.u_diag.slot_source_q[diag_head_slot]
                     && g_diag.u_diag.head_data_q == g_diag.u_diag.slot_row_q[diag_head_slot]);

    a_diag_read_request :
    assert property (g_diag.u_diag.rmw_valid_s1
                     |-> g_diag.u_diag.rmw_req_s1
                     == g_diag.u_diag.slot_req_q[g_diag.u_diag.rmw_slot_s1]);

    a_diag_accept_free_slot :
    assert property (diag_accept |-> !diag_slot_valid[diag_accept_slot]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        diag_accept_count_q <= '0;
        diag_retire_count_q <= '0;
      end else begin
        if (diag_accept) begin
          diag_accept_count_q <= diag_accept_count_q + 1'b1;
        end
        if (diag_retire) begin
          diag_retire_count_q <= diag_retire_count_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (diag_accept) begin
        diag_stamp_q[diag_accept_slot] <= diag_accept_count_q;
      end
    end

    a_diag_retire_in_order :
    assert property (diag_retire |-> diag_slot_valid[diag_head_slot]
                     && diag_stamp_q[diag_head_slot] == diag_retire_count_q);

    a_diag_ctl_answer :
    assert property (diag_retire_ctl |-> diag_ctl_rsp_valid);

    a_diag_upd_answer :
    assert property (diag_retire_upd |-> diag_upd_rsp_valid);

    a_diag_answers_only_at_retire :
    assert property ((diag_ctl_rsp_valid |-> diag_retire_ctl)
                     and (diag_upd_rsp_valid |-> diag_retire_upd));

    // The reciprocal answers in a fixed number of cycles
    a_recip_latency :
    assert property (rst_n && g_diag.u_diag.u_recip.in_valid
                     |-> ##14 g_diag.u_diag.u_recip.out_valid);

    c_diag_list_full :
    cover property (diag_slot_valid == '1);
  end else begin : g_no_diag_checks
    a_no_diag :
    assert property (!diag_ctl_req_ready && !diag_upd_req_ready && !diag_ctl_rsp_valid
                     && !diag_upd_rsp_valid);
  end

endmodule

bind gmb_vec_coef gmb_vec_coef_chk #(
    .UPSTREAM(UPSTREAM)
) u_gmb_vec_coef_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mat_coef_rd_valid   (mat_coef_rd_valid),
    .mat_coef_rd_row     (mat_coef_rd_row),
    .upd_coef_req_valid  (upd_coef_req_valid),
    .coef_upd_req_ready  (coef_upd_req_ready),
    .upd_coef_req        (upd_coef_req),
    .ctl_coef_req_valid  (ctl_coef_req_valid),
    .coef_ctl_req_ready  (coef_ctl_req_ready),
    .ctl_coef_req        (ctl_coef_req),
    .coef_ctl_rsp_valid  (coef_ctl_rsp_valid),
    .ctl_coef_clear_valid(ctl_coef_clear_valid),
    .ctl_coef_clear      (ctl_coef_clear),
    .coef_ctl_clear_busy (coef_ctl_clear_busy),
    .coef_ctl_clear_done (coef_ctl_clear_done),
    .mat_diag_rd_valid   (mat_diag_rd_valid),
    .mat_diag_rd_row     (mat_diag_rd_row),
    .upd_diag_req_valid  (upd_diag_req_valid),
    .diag_upd_req_ready  (diag_upd_req_ready),
    .upd_diag_req        (upd_diag_req),
    .diag_upd_rsp_valid  (diag_upd_rsp_valid),
    .ctl_diag_req_valid  (ctl_diag_req_valid),
    .diag_ctl_req_ready  (diag_ctl_req_ready),
    .ctl_diag_req        (ctl_diag_req),
    .diag_ctl_rsp_valid  (diag_ctl_rsp_valid),
    .coef_clear_grant    (u_store.clr_grant),
    .coef_ram_en         (u_store.ram_en),
    .coef_ram_we         (u_store.ram_we),
    .coef_ram_addr       (u_store.ram_addr),
    .coef_clear_busy     (coef_clr_busy),
    .clear_running       (u_clear.state_q != 2'd0),
    .diag_clear_busy     (diag_clr_busy)
);
