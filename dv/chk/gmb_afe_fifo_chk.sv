// Checker for gmb_afe_fifo

module gmb_afe_fifo_chk
  import gmb_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    parameter  int unsigned DEPTH            = 8,
    localparam int unsigned FillWidth        = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                        s_afe_tvalid,
    input logic                                        s_afe_tready,
    input logic [SamplesPerBeatMax*AfeSampleWidth-1:0] s_afe_tdata,
    input logic [                       LineWidth-1:0] s_afe_tid,

    input logic                                             afe_tim_valid,
    input logic                                             tim_afe_ready,
    input logic [        LineWidth-1:0]                     afe_tim_line,
    input logic [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] afe_tim_sample,
    input logic                                             afe_ctl_overrun,
    input logic [        FillWidth-1:0]                     fifo_fill
);

  // The contract allows one beat per line per 11 cycles plus 200 ppm, so two
  // beats of one line are never closer than 10 cycles at the source. In the
  // line card the four lines share the port, and a beat can queue behind the
  // other three, so each line is held to a leaky bucket of 10 cycles a beat
  // with that much jitter allowed.
  localparam int unsigned ContractGap = 10;
  localparam int unsigned ContractJitter = NUM_LINES - 1;
  localparam int unsigned BucketWidth = $clog2(ContractGap + ContractJitter + 1);
  localparam logic [FillWidth-1:0] FullFill = FillWidth'(DEPTH);

  logic                   afe_push;
  logic [  LineWidth-1:0] push_line;
  logic [BucketWidth-1:0] line_bucket_q   [NUM_LINES];
  logic                   contract_kept_q;
  logic                   push_too_close;
  logic [  FillWidth-1:0] fill_max_q;

  assign afe_push  = s_afe_tvalid && s_afe_tready;
  assign push_line = (NUM_LINES > 1) ? s_afe_tid : '0;

  always_comb begin
    push_too_close = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (afe_push && (32'(push_line) == l) &&
          (line_bucket_q[l] > BucketWidth'(ContractJitter))) begin
        push_too_close = 1'b1;
      end
    end
  end

  // Input rate against the contract
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contract_kept_q <= 1'b1;
      fill_max_q      <= '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        line_bucket_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (afe_push && (32'(push_line) == l) && !push_too_close) begin
          line_bucket_q[l] <= line_bucket_q[l] + BucketWidth'(ContractGap - 1);
        end else if (line_bucket_q[l] != '0) begin
          line_bucket_q[l] <= line_bucket_q[l] - 1'b1;
        end
      end
      if (push_too_close) begin
        contract_kept_q <= 1'b0;
      end
      if (fifo_fill > fill_max_q) begin
        fill_max_q <= fifo_fill;
      end
    end
  end

  final begin
    $display("gmb_afe_fifo_chk %m: largest fill %0d of %0d, contract %s", fill_max_q, DEPTH,
             contract_kept_q ? "kept" : "broken by the source");
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ready only for reset and a full FIFO
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_afe_tready);

  // The sampled reset in the antecedent keeps the release edge, where ready
  // is still low, out of the check.
  a_ready_unless_full :
  assert property (rst_n |-> s_afe_tready == (fifo_fill != FullFill));

  a_overrun_when_full :
  assert property (afe_ctl_overrun == (fifo_fill == FullFill));

  // Source side of the stream
  a_tvalid_known :
  assert property (!$isunknown(s_afe_tvalid));

  a_tdata_known :
  assert property (s_afe_tvalid |-> !$isunknown({s_afe_tdata, s_afe_tid}));

  a_tvalid_held :
  assert property (s_afe_tvalid && !s_afe_tready |=> s_afe_tvalid && $stable(
      s_afe_tdata
  ) && $stable(
      s_afe_tid
  ));

  // Sink side
  a_head_known :
  assert property (afe_tim_valid |-> !$isunknown({afe_tim_line, afe_tim_sample}));

  a_head_held :
  assert property (rst_n && afe_tim_valid && !tim_afe_ready |=> afe_tim_valid && $stable(
      afe_tim_line
  ) && $stable(
      afe_tim_sample
  ));

  if (SAMPLES_PER_BEAT < SamplesPerBeatMax) begin : g_unused_slot
    a_unused_slot_zero :
    assert property (afe_tim_sample[SamplesPerBeatMax-1:SAMPLES_PER_BEAT] == '0);
  end

  if (NUM_LINES == 1) begin : g_single_line
    a_line_zero :
    assert property (afe_tim_valid |-> afe_tim_line == '0);
  end

  // Within the contract the FIFO never fills
  a_never_full_in_contract :
  assert property (contract_kept_q |-> fifo_fill != FullFill);

  for (genvar level = 1; level <= DEPTH; level++) begin : g_fill_cover
    c_fill :
    cover property (fifo_fill == FillWidth'(level));
  end

endmodule

bind gmb_afe_fifo gmb_afe_fifo_chk #(
    .NUM_LINES       (NUM_LINES),
    .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
    .DEPTH           (Depth)
) u_gmb_afe_fifo_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_afe_tvalid   (s_afe_tvalid),
    .s_afe_tready   (s_afe_tready),
    .s_afe_tdata    (s_afe_tdata),
    .s_afe_tid      (s_afe_tid),
    .afe_tim_valid  (afe_tim_valid),
    .tim_afe_ready  (tim_afe_ready),
    .afe_tim_line   (afe_tim_line),
    .afe_tim_sample (afe_tim_sample),
    .afe_ctl_overrun(afe_ctl_overrun),
    .fifo_fill      (fifo_fill)
);
