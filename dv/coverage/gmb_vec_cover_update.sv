// Cover points of the update unit: report drops and each direction's sync path
module gmb_vec_cover_update
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                mat_upd_err_valid,
    input gmb_vec_upd_events_t upd_ctl_events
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
    hits["vec_drop_age"] = 0;
    hits["vec_drop_adapt"] = 0;
    hits["vec_drop_incomplete"] = 0;
    hits["vec_drop_band"] = 0;
    hits["vec_ds_sync_errors_applied"] = 0;
    hits["vec_ds_sync_table_entry_used"] = 0;
    hits["vec_us_sync_errors"] = 0;
    hits["vec_us_sync_skipped"] = 0;
    hits["vec_us_sync_update_done"] = 0;
  end

  // Upstream error runs, counted once per run
  logic err_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= mat_upd_err_valid;
      if (mat_upd_err_valid && !err_valid_q) hit("vec_us_sync_errors");
      if (upd_ctl_events.sync_skip) hit("vec_us_sync_skipped");
      if (upd_ctl_events.sync_done) hit("vec_us_sync_update_done");
      hit("vec_drop_age", $countones(upd_ctl_events.drop_age));
      hit("vec_drop_adapt", $countones(upd_ctl_events.drop_adapt));
      hit("vec_drop_incomplete", $countones(upd_ctl_events.drop_incomplete));
      hit("vec_drop_band", $countones(upd_ctl_events.drop_band));
      hit("vec_ds_sync_errors_applied", $countones(upd_ctl_events.applied));

      // Every verdict but age means the sample found its entry in the sync table
      hit("vec_ds_sync_table_entry_used", $countones(
          upd_ctl_events.applied | upd_ctl_events.drop_adapt
          | upd_ctl_events.drop_incomplete | upd_ctl_events.drop_band
          ));
    end
  end

endmodule

bind gmb_vec_update gmb_vec_cover_update u_gmb_vec_cover_update (
    .clk              (clk),
    .rst_n            (rst_n),
    .mat_upd_err_valid(mat_upd_err_valid),
    .upd_ctl_events   (upd_ctl_events)
);
