// Checker for gmb_teq

module gmb_teq_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned STEPS = 8,
    parameter int unsigned LATENCY = 18,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1,
    localparam int unsigned SampleIndexWidth = (SAMPLES_PER_BEAT > 1) ? $clog2(SAMPLES_PER_BEAT) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                    tim_teq_valid,
    input logic                                    teq_tim_ready,
    input gmb_sample_tag_t [SamplesPerBeatMax-1:0] tim_teq_tag,

    input logic                          teq_buf_valid,
    input gmb_teq_beat_t                 teq_buf_beat,
    input logic          [NUM_LINES-1:0] teq_ctl_bank_done,

    input logic         ctl_teq_tbl_valid,
    input logic         teq_ctl_tbl_ack,
    input gmb_tbl_rsp_t teq_ctl_tbl_rsp,

    input logic tag_push_ready,
    input logic tag_head_valid,
    input logic beat_done,

    input logic                        issue_active,
    input logic [SampleIndexWidth-1:0] issue_sample,
    input logic                        issue_first,
    input logic                        issue_bank,
    input logic [  LineIndexWidth-1:0] job_line,
    input logic                        commit_take,
    input logic [       LineWidth-1:0] commit_line,
    input logic                        commit_bank
);

  localparam int unsigned CoefSignBits = ApbDataWidth - TeqCoefWidth + 1;

  localparam int unsigned SettleWidth = $clog2(LATENCY + 1);

  logic            [        NUM_LINES-1:0] bank_done_expected;
  logic                                    delay_valid_q      [LATENCY];
  gmb_sample_tag_t [SamplesPerBeatMax-1:0] delay_tag_q        [LATENCY];
  logic            [        NUM_LINES-1:0] delay_bank_done_q  [LATENCY];
  logic            [      SettleWidth-1:0] settle_count_q;
  logic                                    settled;

  // Latency checks look back LATENCY cycles, so they wait that long after
  // reset, which drops the beats in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (!settled) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  assign settled = (settle_count_q == SettleWidth'(LATENCY));

  always_comb begin
    bank_done_expected = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      if (tim_teq_valid && tim_teq_tag[s].period_start && tim_teq_tag[s].ev_bank) begin
        bank_done_expected[tim_teq_tag[s].line[LineIndexWidth-1:0]] = 1'b1;
      end
    end
  end

  // What the TEQ was given LATENCY cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) begin
        delay_valid_q[i]     <= 1'b0;
        delay_bank_done_q[i] <= '0;
      end
    end else begin
      delay_valid_q[0]     <= tim_teq_valid;
      delay_bank_done_q[0] <= bank_done_expected;
      for (int i = 1; i < LATENCY; i++) begin
        delay_valid_q[i]     <= delay_valid_q[i-1];
        delay_bank_done_q[i] <= delay_bank_done_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_tag_q[0] <= tim_teq_tag;
    for (int i = 1; i < LATENCY; i++) begin
      delay_tag_q[i] <= delay_tag_q[i-1];
    end
  end

  // Tags of the beat in work and the bank each line read last
  gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0] job_tag_q;
  gmb_sample_tag_t                        issue_tag;
  logic            [       NUM_LINES-1:0] used_q;
  logic            [       NUM_LINES-1:0] used_bank_q;
  logic                                   commit_clash;

  always_ff @(posedge clk) begin
    if (tim_teq_valid) begin
      job_tag_q <= tim_teq_tag[SAMPLES_PER_BEAT-1:0];
    end
  end

  always_comb begin
    issue_tag = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      if (issue_sample == SampleIndexWidth'(s)) begin
        issue_tag = job_tag_q[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q      <= '0;
      used_bank_q <= '0;
    end else if (issue_active && issue_first) begin
      used_q[job_line]      <= 1'b1;
      used_bank_q[job_line] <= issue_bank;
    end
  end

  // A commit must not write a bank that a sample of its line in the TEQ
  // still has to read
  always_comb begin
    commit_clash = 1'b0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      if (issue_active && 32'(issue_sample) <= s && job_tag_q[s].line == commit_line &&
          job_tag_q[s].bank == commit_bank) begin
        commit_clash = 1'b1;
      end
      if (tim_teq_valid && tim_teq_tag[s].line == commit_line &&
          tim_teq_tag[s].bank == commit_bank) begin
        commit_clash = 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Pacing
  a_ready_known :
  assert property (!$isunknown({teq_tim_ready, teq_buf_valid, teq_ctl_bank_done, teq_ctl_tbl_ack}));

  a_beat_only_after_ready :
  assert property (tim_teq_valid |-> $past(teq_tim_ready));

  a_beats_spaced :
  assert property (tim_teq_valid |=> !tim_teq_valid [* STEPS - 1]);

  a_tag_room :
  assert property (tim_teq_valid |-> tag_push_ready);

  a_tag_present :
  assert property (beat_done |-> tag_head_valid);

  // Fixed latency, tags untouched
  a_fixed_latency :
  assert property (settled |-> teq_buf_valid == delay_valid_q[LATENCY-1]);

  a_tags_unchanged :
  assert property (settled && teq_buf_valid |-> teq_buf_beat.tag == delay_tag_q[LATENCY-1]);

  a_output_known :
  assert property (teq_buf_valid |-> !$isunknown(teq_buf_beat));

  a_bank_done :
  assert property (settled |-> teq_ctl_bank_done == delay_bank_done_q[LATENCY-1]);

  // Bank in use
  a_step_bank :
  assert property (issue_active |->
      issue_bank == issue_tag.bank && 32'(job_line) == 32'(issue_tag.line));

  a_bank_changes_at_period_start :
  assert property (issue_active && issue_first && used_q[job_line] &&
      issue_bank != used_bank_q[job_line] |-> issue_tag.period_start);

  a_commit_bank_idle :
  assert property (commit_take |-> !commit_clash);

  // Table port
  a_ack_bounded :
  assert property (ctl_teq_tbl_valid && !teq_ctl_tbl_ack |->
      ##[1:TableAckCyclesMax] teq_ctl_tbl_ack);

  a_ack_answers_request :
  assert property (teq_ctl_tbl_ack |-> $past(ctl_teq_tbl_valid));

  a_rsp_format :
  assert property (teq_ctl_tbl_ack |->
      !teq_ctl_tbl_rsp.err &&
      teq_ctl_tbl_rsp.rdata[TableDataWidth-1:ApbDataWidth] == '0 &&
      (teq_ctl_tbl_rsp.rdata[ApbDataWidth-1:TeqCoefWidth-1] == '0 ||
       teq_ctl_tbl_rsp.rdata[ApbDataWidth-1:TeqCoefWidth-1] == {CoefSignBits{1'b1}}));

  c_back_to_back_beats :
  cover property (tim_teq_valid ##STEPS tim_teq_valid);

  c_table_write :
  cover property (teq_ctl_tbl_ack);

endmodule

bind gmb_teq gmb_teq_chk #(
    .NUM_LINES       (NUM_LINES),
    .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
    .STEPS           (Steps),
    .LATENCY         (Latency)
) u_gmb_teq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tim_teq_valid    (tim_teq_valid),
    .teq_tim_ready    (teq_tim_ready),
    .tim_teq_tag      (tim_teq_beat.tag),
    .teq_buf_valid    (teq_buf_valid),
    .teq_buf_beat     (teq_buf_beat),
    .teq_ctl_bank_done(teq_ctl_bank_done),
    .ctl_teq_tbl_valid(ctl_teq_tbl_valid),
    .teq_ctl_tbl_ack  (teq_ctl_tbl_ack),
    .teq_ctl_tbl_rsp  (teq_ctl_tbl_rsp),
    .tag_push_ready   (tag_push_ready),
    .tag_head_valid   (tag_head_valid),
    .beat_done        (beat_done),
    .issue_active     (issue_active_q),
    .issue_sample     (issue_sample),
    .issue_first      (issue_group == '0),
    .issue_bank       (issue_bank),
    .job_line         (job_line_q),
    .commit_take      (commit_take),
    .commit_line      (slv_teq_commit_line),
    .commit_bank      (commit_bank)
);
