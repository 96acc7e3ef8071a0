// Cover points of a coefficient store: changes that meet on one row
module gmb_vec_cover_coef
  import gmb_vec_pkg::*;
#(
    parameter int unsigned MEET_WINDOW = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                    upd_coef_req_valid,
    input logic                                    coef_upd_req_ready,
    input gmb_vec_coef_req_t                       upd_coef_req,
    input logic                                    ctl_coef_req_valid,
    input logic                                    coef_ctl_req_ready,
    input gmb_vec_coef_req_t                       ctl_coef_req,
    input logic                                    coef_clear_grant,
    input logic                                    coef_ram_en,
    input logic              [VecRowAddrWidth-1:0] coef_ram_addr
);

  // Hits by name. The first hit of each point is printed at once, so a run
  // that stops on a failure still shows what it reached, and the rest at the end.
  longint hits[string];
  bit shown[string];

  function automatic void hit(input string name, input longint amount = 1);
    if (amount == 0) return;
    if (!shown.exists(name)) begin
      $display("GMB-COVER %s 1", name);
      shown[name] = 1'b1;
      amount--;
    end
    hits[name] += amount;
  endfunction

  final begin
    foreach (hits[name]) $display("GMB-COVER %s %0d", name, hits[name]);
  end

  initial begin
    hits["vec_meet_apb_update"] = 0;
    hits["vec_meet_update_clear"] = 0;
    hits["vec_meet_apb_clear"] = 0;
    hits["vec_meet_two_updates"] = 0;
  end

  // Last cycle in which each source changed each row
  typedef logic [VecRowAddrWidth-1:0] row_t;
  longint cycle;
  longint apb_at[row_t];
  longint update_at[row_t];
  longint clear_at[row_t];

  function automatic bit near(ref longint at[row_t], input row_t row, input longint now);
    return at.exists(row) && now - at[row] <= longint'(MEET_WINDOW);
  endfunction

  logic apb_change;
  logic update_change;
  logic clear_access;
  assign apb_change = ctl_coef_req_valid && coef_ctl_req_ready && ctl_coef_req.op != COEF_OP_READ;
  assign update_change = upd_coef_req_valid && coef_upd_req_ready && upd_coef_req.op != COEF_OP_READ;
  assign clear_access = coef_clear_grant && coef_ram_en;

  // A meeting is a second change of a row within MEET_WINDOW cycles of the
  // first, while the first is still between its read and its write. Requests
  // of two sources on one row in one cycle meet as well.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      apb_at.delete();
      update_at.delete();
      clear_at.delete();
    end else begin
      cycle++;

      if (ctl_coef_req_valid && upd_coef_req_valid && ctl_coef_req.op != COEF_OP_READ
          && upd_coef_req.op != COEF_OP_READ && ctl_coef_req.row == upd_coef_req.row)
        hit("vec_meet_apb_update");

      if (apb_change) begin
        if (near(update_at, ctl_coef_req.row, cycle)) hit("vec_meet_apb_update");
        if (near(clear_at, ctl_coef_req.row, cycle)) hit("vec_meet_apb_clear");
        apb_at[ctl_coef_req.row] = cycle;
      end

      if (update_change) begin
        if (near(apb_at, upd_coef_req.row, cycle)) hit("vec_meet_apb_update");
        if (near(update_at, upd_coef_req.row, cycle)) hit("vec_meet_two_updates");
        if (near(clear_at, upd_coef_req.row, cycle)) hit("vec_meet_update_clear");
        update_at[upd_coef_req.row] = cycle;
      end

      if (clear_access) begin
        if (near(apb_at, coef_ram_addr, cycle)) hit("vec_meet_apb_clear");
        if (near(update_at, coef_ram_addr, cycle)) hit("vec_meet_update_clear");
        clear_at[coef_ram_addr] = cycle;
      end
    end
  end

endmodule

bind gmb_vec_coef gmb_vec_cover_coef u_gmb_vec_cover_coef (
    .clk               (clk),
    .rst_n             (rst_n),
    .upd_coef_req_valid(upd_coef_req_valid),
    .coef_upd_req_ready(coef_upd_req_ready),
    .upd_coef_req      (upd_coef_req),
    .ctl_coef_req_valid(ctl_coef_req_valid),
    .coef_ctl_req_ready(coef_ctl_req_ready),
    .ctl_coef_req      (ctl_coef_req),
    .coef_clear_grant  (u_store.clr_grant),
    .coef_ram_en       (u_store.ram_en),
    .coef_ram_addr     (u_store.ram_addr)
);
