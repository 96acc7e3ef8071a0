// Cover points of the update unit: report drops and each direction's sync path
module gmb_vec_cover_update
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                mat_upd_err_valid,
    input gmb_vec_upd_events_t upd_ctl_events
);

  // Counters
  longint drop_age;
  longint drop_adapt;
  longint drop_incomplete;
  longint drop_band;
  longint ds_applied;
  longint ds_entry_used;
  longint us_sync_errors;
  longint us_sync_skip;
  longint us_sync_done;

  // Upstream error runs, counted once per run
  logic err_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= mat_upd_err_valid;
      if (mat_upd_err_valid && !err_valid_q) us_sync_errors++;
      if (upd_ctl_events.sync_skip) us_sync_skip++;
      if (upd_ctl_events.sync_done) us_sync_done++;
      drop_age += $countones(upd_ctl_events.drop_age);
      drop_adapt += $countones(upd_ctl_events.drop_adapt);
      drop_incomplete += $countones(upd_ctl_events.drop_incomplete);
      drop_band += $countones(upd_ctl_events.drop_band);
      ds_applied += $countones(upd_ctl_events.applied);

      // Every verdict but age means the sample found its entry in the sync table
      ds_entry_used += $countones(
          upd_ctl_events.applied | upd_ctl_events.drop_adapt
          | upd_ctl_events.drop_incomplete | upd_ctl_events.drop_band
      );
    end
  end

  final begin
    $display("GMB-COVER vec_drop_age %0d", drop_age);
    $display("GMB-COVER vec_drop_adapt %0d", drop_adapt);
    $display("GMB-COVER vec_drop_incomplete %0d", drop_incomplete);
    $display("GMB-COVER vec_drop_band %0d", drop_band);
    $display("GMB-COVER vec_ds_sync_errors_applied %0d", ds_applied);
    $display("GMB-COVER vec_ds_sync_table_entry_used %0d", ds_entry_used);
    $display("GMB-COVER vec_us_sync_errors %0d", us_sync_errors);
    $display("GMB-COVER vec_us_sync_skipped %0d", us_sync_skip);
    $display("GMB-COVER vec_us_sync_update_done %0d", us_sync_done);
  end

endmodule

bind gmb_vec_update gmb_vec_cover_update u_gmb_vec_cover_update (
    .clk              (clk),
    .rst_n            (rst_n),
    .mat_upd_err_valid(mat_upd_err_valid),
    .upd_ctl_events   (upd_ctl_events)
);
