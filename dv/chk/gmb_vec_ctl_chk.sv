// Checker for gmb_vec_ctl

module gmb_vec_ctl_chk
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic [VecApbDataWidth-1:0] prdata,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,

    input logic ctl_us_flush,
    input logic us_ctl_flush_busy,
    input logic us_ctl_flush_done,
    input logic us_status_flush_busy,
    input logic ctl_ds_flush,
    input logic ds_ctl_flush_busy,
    input logic ds_ctl_flush_done,
    input logic ds_status_flush_busy,
    input logic ctl_us_sync_commit,
    input logic ctl_ds_sync_commit,

    input logic          ctl_us_clear_valid,
    input gmb_vec_mask_t us_ctl_clear_busy,
    input logic          us_ctl_clear_done,
    input gmb_vec_mask_t us_status_clear_busy,
    input logic          ctl_ds_clear_valid,
    input gmb_vec_mask_t ds_ctl_clear_busy,
    input logic          ds_ctl_clear_done,
    input gmb_vec_mask_t ds_status_clear_busy,

    input logic              ctl_us_pat_req_valid,
    input logic              us_ctl_pat_req_ready,
    input gmb_vec_pat_req_t  ctl_us_pat_req,
    input logic              ctl_ds_pat_req_valid,
    input logic              ds_ctl_pat_req_ready,
    input gmb_vec_pat_req_t  ctl_ds_pat_req,
    input logic              ctl_us_coef_req_valid,
    input logic              us_ctl_coef_req_ready,
    input gmb_vec_coef_req_t ctl_us_coef_req,
    input logic              ctl_ds_coef_req_valid,
    input logic              ds_ctl_coef_req_ready,
    input gmb_vec_coef_req_t ctl_ds_coef_req,
    input logic              ctl_diag_req_valid,
    input logic              diag_ctl_req_ready,
    input gmb_vec_diag_req_t ctl_diag_req
);

  // The store answers within 64 cycles of the setup phase, and the access
  // phase starts one cycle after it.
  localparam int unsigned AccessWaitMax = 63;
  localparam int unsigned WaitWidth = 7;
  localparam int unsigned Windows = 5;

  logic [WaitWidth-1:0] wait_q;
  logic [  Windows-1:0] window_valid;
  logic [  Windows-1:0] window_ready;
  logic [  Windows-1:0] window_taken;
  logic [          1:0] taken_q;
  logic                 access_phase;

  assign access_phase = psel && penable;

  assign window_valid = {
    ctl_us_pat_req_valid,
    ctl_ds_pat_req_valid,
    ctl_us_coef_req_valid,
    ctl_ds_coef_req_valid,
    ctl_diag_req_valid
  };
  assign window_ready = {
    us_ctl_pat_req_ready,
    ds_ctl_pat_req_ready,
    us_ctl_coef_req_ready,
    ds_ctl_coef_req_ready,
    diag_ctl_req_ready
  };
  assign window_taken = window_valid & window_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Nothing completes in reset
  // These hold in reset, so they are not disabled by it. The first edge of
  // the run is skipped: a synchronized reset that starts low never falls, so
  // flops with a random start value are only reset at that edge.
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  a_no_ready_in_reset :
  assert property (disable iff (1'b0) started_q && !rst_n |-> !pready && !pslverr && !irq);

  a_no_request_in_reset :
  assert property (disable iff (1'b0) started_q && !rst_n |-> window_valid == '0);

  a_no_command_in_reset :
  assert property (disable iff (1'b0) started_q && !rst_n |->
      !ctl_us_flush && !ctl_ds_flush && !ctl_us_clear_valid && !ctl_ds_clear_valid &&
      !ctl_us_sync_commit && !ctl_ds_sync_commit);

  // APB responses
  a_outputs_known :
  assert property (!$isunknown({pready, pslverr, irq}));

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_ready_in_access :
  assert property (pready |-> access_phase);

  a_read_data_known :
  assert property (pready && !pwrite |-> !$isunknown(prdata));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (access_phase && !pready) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  a_ready_within_bound :
  assert property (wait_q <= WaitWidth'(AccessWaitMax));

  // Window requests
  for (genvar window = 0; window < Windows; window++) begin : g_window
    a_request_in_access :
    assert property (window_valid[window] |-> access_phase);

    a_request_held :
    assert property (window_valid[window] && !window_ready[window] |=> window_valid[window]);
  end

  a_us_pat_stable :
  assert property (ctl_us_pat_req_valid && !us_ctl_pat_req_ready |=> $stable(ctl_us_pat_req));

  a_ds_pat_stable :
  assert property (ctl_ds_pat_req_valid && !ds_ctl_pat_req_ready |=> $stable(ctl_ds_pat_req));

  a_us_coef_stable :
  assert property (ctl_us_coef_req_valid && !us_ctl_coef_req_ready |=> $stable(ctl_us_coef_req));

  a_ds_coef_stable :
  assert property (ctl_ds_coef_req_valid && !ds_ctl_coef_req_ready |=> $stable(ctl_ds_coef_req));

  a_diag_stable :
  assert property (ctl_diag_req_valid && !diag_ctl_req_ready |=> $stable(ctl_diag_req));

  a_one_window_at_once :
  assert property ($onehot0(window_valid));

  // One store request per access, counted until the access completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (pready) begin
      taken_q <= '0;
    end else if (|window_taken && taken_q != 2'd3) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  a_one_request_per_access :
  assert property (taken_q <= 2'd1 && !(taken_q == 2'd1 && |window_taken));

  // Commands are single pulses, and a clear never starts over a running one
  a_us_flush_pulse :
  assert property (ctl_us_flush |=> !ctl_us_flush);

  a_ds_flush_pulse :
  assert property (ctl_ds_flush |=> !ctl_ds_flush);

  a_us_commit_pulse :
  assert property (ctl_us_sync_commit |=> !ctl_us_sync_commit);

  a_ds_commit_pulse :
  assert property (ctl_ds_sync_commit |=> !ctl_ds_sync_commit);

  a_us_clear_idle :
  assert property (ctl_us_clear_valid |-> us_ctl_clear_busy == '0 ##1 !ctl_us_clear_valid);

  a_ds_clear_idle :
  assert property (ctl_ds_clear_valid |-> ds_ctl_clear_busy == '0 ##1 !ctl_ds_clear_valid);

  // STATUS busy after a done
  // The flag must be clear in the cycle after a done unless the far side is
  // busy or a new command pulse is out. This also covers a pulse that met the
  // done and was ignored.
  a_us_flush_status_falls :
  assert property (us_ctl_flush_done ##1 !us_ctl_flush_busy && !ctl_us_flush |->
      !us_status_flush_busy);

  a_ds_flush_status_falls :
  assert property (ds_ctl_flush_done ##1 !ds_ctl_flush_busy && !ctl_ds_flush |->
      !ds_status_flush_busy);

  a_us_clear_status_falls :
  assert property (us_ctl_clear_done ##1 us_ctl_clear_busy == '0 && !ctl_us_clear_valid |->
      us_status_clear_busy == '0);

  a_ds_clear_status_falls :
  assert property (ds_ctl_clear_done ##1 ds_ctl_clear_busy == '0 && !ctl_ds_clear_valid |->
      ds_status_clear_busy == '0);

  // Corners worth seeing
  c_long_window :
  cover property (wait_q > WaitWidth'(20));

  c_error :
  cover property (pslverr);

  c_irq :
  cover property (irq);

  c_us_flush_at_done :
  cover property (ctl_us_flush && us_ctl_flush_done);

  c_ds_flush_at_done :
  cover property (ctl_ds_flush && ds_ctl_flush_done);

endmodule

bind gmb_vec_ctl gmb_vec_ctl_chk u_gmb_vec_ctl_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .irq                  (irq),
    .ctl_us_flush         (ctl_us_flush),
    .us_ctl_flush_busy    (us_ctl_flush_busy),
    .us_ctl_flush_done    (us_ctl_flush_done),
    .us_status_flush_busy (u_us.flush_busy),
    .ctl_ds_flush         (ctl_ds_flush),
    .ds_ctl_flush_busy    (ds_ctl_flush_busy),
    .ds_ctl_flush_done    (ds_ctl_flush_done),
    .ds_status_flush_busy (u_ds.flush_busy),
    .ctl_us_sync_commit   (ctl_us_sync_commit),
    .ctl_ds_sync_commit   (ctl_ds_sync_commit),
    .ctl_us_clear_valid   (ctl_us_clear_valid),
    .us_ctl_clear_busy    (us_ctl_clear_busy),
    .us_ctl_clear_done    (us_ctl_clear_done),
    .us_status_clear_busy (u_us.clear_busy_lines),
    .ctl_ds_clear_valid   (ctl_ds_clear_valid),
    .ds_ctl_clear_busy    (ds_ctl_clear_busy),
    .ds_ctl_clear_done    (ds_ctl_clear_done),
    .ds_status_clear_busy (u_ds.clear_busy_lines),
    .ctl_us_pat_req_valid (ctl_us_pat_req_valid),
    .us_ctl_pat_req_ready (us_ctl_pat_req_ready),
    .ctl_us_pat_req       (ctl_us_pat_req),
    .ctl_ds_pat_req_valid (ctl_ds_pat_req_valid),
    .ds_ctl_pat_req_ready (ds_ctl_pat_req_ready),
    .ctl_ds_pat_req       (ctl_ds_pat_req),
    .ctl_us_coef_req_valid(ctl_us_coef_req_valid),
    .us_ctl_coef_req_ready(us_ctl_coef_req_ready),
    .ctl_us_coef_req      (ctl_us_coef_req),
    .ctl_ds_coef_req_valid(ctl_ds_coef_req_valid),
    .ds_ctl_coef_req_ready(ds_ctl_coef_req_ready),
    .ctl_ds_coef_req      (ctl_ds_coef_req),
    .ctl_diag_req_valid   (ctl_diag_req_valid),
    .diag_ctl_req_ready   (diag_ctl_req_ready),
    .ctl_diag_req         (ctl_diag_req)
);
