// Proof properties of the sync tracker, as concurrent assertions

module gmb_vec_matrix_formal_chk
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      head_valid,
    input logic [   VecSeqWidth-1:0] head_index,
    input logic                      sync_ready,
    input logic                      sync_is_sync,
    input logic [   VecSeqWidth-1:0] sync_count,
    input logic                      head_take,
    input logic [VecPeriodWidth-1:0] sync_period,

    input logic              ctl_mat_sync_commit,
    input gmb_vec_sync_ref_t ctl_mat_sync_ref,
    input gmb_vec_sync_ref_t mat_ctl_sync_ref
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reference of the set at the head
  gmb_vec_sync_ref_t                   reference_q;
  gmb_vec_sync_ref_t                   expect_ref;
  logic              [VecSeqWidth-1:0] step;
  logic              [  VecSeqWidth:0] dividend;

  assign step = head_index - reference_q.index;
  assign dividend = (VecSeqWidth + 1)'(reference_q.phase) + (VecSeqWidth + 1)'(step);

  always_comb begin
    expect_ref = reference_q;
    expect_ref.index = head_index;
    if (sync_period != '0) begin
      expect_ref.phase = VecPeriodWidth'(dividend % (VecSeqWidth + 1)'(sync_period));
      expect_ref.count = reference_q.count
          + VecSeqWidth'(dividend / (VecSeqWidth + 1)'(sync_period));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
    end else if (ctl_mat_sync_commit) begin
      reference_q <= ctl_mat_sync_ref;
    end else if (head_take) begin
      reference_q <= expect_ref;
    end
  end

  // Reference and result
  a_sync_reference :
  assert property (mat_ctl_sync_ref == reference_q);

  a_sync_result :
  assert property (sync_ready |->
      sync_is_sync == ((sync_period != '0) && (expect_ref.phase == '0))
      && sync_count == expect_ref.count);

  a_sync_take_ready :
  assert property (head_take |-> sync_ready);

  logic unused_head_valid;
  assign unused_head_valid = head_valid;

endmodule

bind gmb_vec_sync gmb_vec_matrix_formal_chk u_gmb_vec_matrix_formal_chk (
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
    .mat_ctl_sync_ref   (mat_ctl_sync_ref)
);
