// Proof harness for the sync tracker at a small period

module gmb_vec_sync_formal
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned PERIOD_MAX = 5,
    parameter  int unsigned STEP_MAX   = 4,
    localparam int unsigned Rounds     = 6,
    localparam int unsigned Padded     = 3 * Rounds
) (
    input logic clk,
    input logic rst_n,

    input logic                      head_valid,
    input logic [   VecSeqWidth-1:0] head_index,
    input logic                      head_take,
    input logic [VecPeriodWidth-1:0] sync_period,

    input logic              ctl_mat_sync_commit,
    input gmb_vec_sync_ref_t ctl_mat_sync_ref
);

  logic                                      sync_ready;
  logic                                      sync_is_sync;
  logic                [    VecSeqWidth-1:0] sync_count;
  gmb_vec_sync_ref_t                         mat_ctl_sync_ref;
  gmb_vec_sync_entry_t                       sync_upd_entry;
  logic                [VecPatternWidth-1:0] pat_mat_rd_data;
  logic                                      pat_upd_rd_ready;
  logic                                      pat_upd_rsp_valid;
  logic                [VecPatternWidth-1:0] pat_upd_rsp_data;
  logic                                      pat_ctl_req_ready;
  logic                                      pat_ctl_rsp_valid;
  logic                [VecPatternWidth-1:0] pat_ctl_rsp_data;

  gmb_vec_sync #(
      .UPSTREAM(1'b1)
  ) u_sync (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (head_valid),
      .head_index         (head_index),
      .sync_ready         (sync_ready),
      .sync_is_sync       (sync_is_sync),
      .sync_count         (sync_count),
      .head_take          (head_take),
      .sync_period        (sync_period),
      .ctl_mat_sync_commit(ctl_mat_sync_commit),
      .ctl_mat_sync_ref   (ctl_mat_sync_ref),
      .mat_ctl_sync_ref   (mat_ctl_sync_ref),
      .table_write        (1'b0),
      .table_entry        ('0),
      .upd_sync_rd_count  ('0),
      .sync_upd_entry     (sync_upd_entry),
      .mat_pat_rd_valid   (1'b0),
      .mat_pat_rd_tone    ('0),
      .pat_mat_rd_data    (pat_mat_rd_data),
      .upd_pat_rd_valid   (1'b0),
      .pat_upd_rd_ready   (pat_upd_rd_ready),
      .upd_pat_rd_tone    ('0),
      .pat_upd_rsp_valid  (pat_upd_rsp_valid),
      .pat_upd_rsp_data   (pat_upd_rsp_data),
      .ctl_pat_req_valid  (1'b0),
      .pat_ctl_req_ready  (pat_ctl_req_ready),
      .ctl_pat_req        ('0),
      .pat_ctl_rsp_valid  (pat_ctl_rsp_valid),
      .pat_ctl_rsp_data   (pat_ctl_rsp_data)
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

  // Period fixed after reset
  logic [VecPeriodWidth-1:0] period_q;

  always_ff @(posedge clk) begin
    period_q <= sync_period;
  end

  always_comb begin
    assume (32'(sync_period) <= PERIOD_MAX);
    if (!first_cycle_q) begin
      assume (sync_period == period_q);
    end
  end

  // Shadow reference, moved one index at a time
  gmb_vec_sync_ref_t                   shadow_q;
  gmb_vec_sync_ref_t                   expect_ref;
  logic              [VecSeqWidth-1:0] step;

  assign step = head_index - shadow_q.index;

  always_comb begin
    expect_ref = shadow_q;
    expect_ref.index = head_index;
    for (int unsigned s = 0; s < STEP_MAX; s++) begin
      if ((sync_period != '0) && (s < 32'(step))) begin
        if (32'(expect_ref.phase) + 1 == 32'(sync_period)) begin
          expect_ref.phase = '0;
          expect_ref.count = expect_ref.count + 1'b1;
        end else begin
          expect_ref.phase = expect_ref.phase + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (ctl_mat_sync_commit) begin
      shadow_q <= ctl_mat_sync_ref;
    end else if (head_take) begin
      shadow_q <= expect_ref;
    end
  end

  // Inputs
  always_comb begin
    if (!rst_n) begin
      assume (!head_valid && !head_take && !ctl_mat_sync_commit);
    end
    if (head_valid) begin
      assume (32'(step) <= STEP_MAX);
    end
    if (head_take) begin
      assume (sync_ready);
    end
    if (ctl_mat_sync_commit) begin
      assume ((sync_period == '0) ? (ctl_mat_sync_ref.phase == '0) :
              (ctl_mat_sync_ref.phase < sync_period));
    end
  end

  // Division invariants for the induction
  // The tracker's state encoding, which a hierarchical name cannot reach
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRun = 2'd1;
  localparam logic [1:0] StateDone = 2'd2;

  logic [Padded-1:0] dividend;
  logic [       2:0] rounds_done;
  logic [Padded-1:0] dividend_top;

  assign dividend = Padded'(u_sync.ref_q.phase) + Padded'(16'(u_sync.div_index_q - u_sync.ref_q.index));
  assign rounds_done = (u_sync.div_state_q == StateDone) ? 3'(Rounds) :
      3'(Rounds - 32'(u_sync.div_steps_q));
  assign dividend_top = dividend >> (Padded - 3 * 32'(rounds_done));

  // Properties
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      assert (mat_ctl_sync_ref == shadow_q);
      assert ((sync_period == '0) ? (shadow_q.phase == '0) : (shadow_q.phase < sync_period));

      if (sync_ready) begin
        assert (sync_is_sync == ((sync_period != '0) && (expect_ref.phase == '0)));
        assert (sync_count == expect_ref.count);
      end

      if (u_sync.div_state_q == StateRun) begin
        assert (u_sync.div_steps_q != '0 && 32'(u_sync.div_steps_q) <= Rounds);
      end
      if ((u_sync.div_state_q != StateIdle) && (u_sync.div_period_q != '0)) begin
        assert (u_sync.div_period_q == sync_period);
        assert (u_sync.div_dividend_q == Padded'(dividend << (3 * 32'(rounds_done))));
        assert (u_sync.div_remainder_q == 10'(dividend_top % Padded'(sync_period)));
        assert (u_sync.div_quotient_q == dividend_top / Padded'(sync_period));
      end
    end
  end

endmodule
