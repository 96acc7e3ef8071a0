// Time-domain equalizer
//
// A beat is filtered on arrival: its samples are shifted into the line's own
// delay line, and a copy of that window is then fed to the multipliers one tap
// group per cycle, with the taps of the bank named in each sample's tag. The
// CPE spends 8 cycles on a two-sample beat and the line card 2 cycles on a
// one-sample beat, so ready is simply a slot counter. Tags ride in a small
// FIFO beside the fixed-latency arithmetic and rejoin their samples at the end.

module gmb_teq
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned MULTS            = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic         tim_teq_valid,
    output logic         teq_tim_ready,
    input  gmb_in_beat_t tim_teq_beat,

    input gmb_line_cfg_t   [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    output logic                          teq_buf_valid,
    output gmb_teq_beat_t                 teq_buf_beat,
    output logic          [NUM_LINES-1:0] teq_ctl_bank_done,
    output logic          [NUM_LINES-1:0] teq_ctl_line_busy,

    input  logic         ctl_teq_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         teq_ctl_tbl_ack,
    output gmb_tbl_rsp_t teq_ctl_tbl_rsp,

    input logic                    slv_teq_tap_valid,
    input logic [   LineWidth-1:0] slv_teq_tap_line,
    input logic [ TeqTapWidth-1:0] slv_teq_tap_index,
    input logic [TeqCoefWidth-1:0] slv_teq_tap_value,
    input logic                    slv_teq_commit,
    input logic [   LineWidth-1:0] slv_teq_commit_line,
    input logic [    GenWidth-1:0] slv_teq_commit_gen
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;
  localparam int unsigned SampleIndexWidth = (SAMPLES_PER_BEAT > 1) ? $clog2(SAMPLES_PER_BEAT) : 1;
  localparam int unsigned Groups = TeqTapsMax / MULTS;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Steps = Groups * SAMPLES_PER_BEAT;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned HistoryDepth = TeqTapsMax - 1;
  localparam int unsigned WindowDepth = TeqTapsMax + SAMPLES_PER_BEAT - 1;

  // Beat in to beat out, fixed: schedule, operands, products, tree levels,
  // accumulator, rounding, shift, saturation and the output register. The tag
  // FIFO holds the beats in flight, rounded up to a power of two.
  localparam int unsigned Latency = Steps + $clog2(MULTS) + 7;
  localparam int unsigned TagDepth = 2 ** $clog2((Latency + Steps - 2) / Steps + 1);
  localparam int unsigned TagWidth = SAMPLES_PER_BEAT * $bits(gmb_sample_tag_t);

  typedef logic [AfeSampleWidth-1:0] sample_t;

  // Pacing
  logic [StepWidth-1:0] slot_count_q;
  logic slot_open;

  // Delay lines and the working window
  sample_t history_q[NUM_LINES][HistoryDepth];
  sample_t window_next[WindowDepth];
  sample_t window_q[WindowDepth];
  logic [LineIndexWidth-1:0] beat_line;
  sample_t beat_history[HistoryDepth];
  logic [TeqShiftWidth-1:0] beat_shift;

  // Job in work
  logic [LineIndexWidth-1:0] job_line_q;
  logic [SAMPLES_PER_BEAT-1:0] job_bank_q;
  logic [TeqShiftWidth-1:0] job_shift_q;
  logic issue_active_q;
  logic [StepWidth-1:0] issue_step_q;
  logic [SampleIndexWidth-1:0] issue_sample;
  logic issue_bank;
  logic [GroupWidth-1:0] issue_group;

  // Multiplier feed
  logic [MULTS-1:0][AfeSampleWidth-1:0] teq_mac_x;
  logic [MULTS-1:0][TeqCoefWidth-1:0] teq_mac_coef;
  logic mac_teq_valid;
  logic [SampleIndexWidth-1:0] mac_teq_sample;
  logic [TeqOutWidth-1:0] mac_teq_result;

  // Tags and output
  logic tag_push_ready;
  logic tag_head_valid;
  logic [TagWidth-1:0] tag_push_data;
  logic [TagWidth-1:0] tag_head_data;
  logic [$clog2(TagDepth + 1)-1:0] tag_fill;
  logic beat_done;
  logic [SAMPLES_PER_BEAT-1:0][TeqOutWidth-1:0] out_sample_q;
  gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0] tag_head;
  gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0] out_tag_q;
  logic out_valid_q;
  logic [NUM_LINES-1:0] bank_done_q;
  logic [NUM_LINES-1:0] bank_done_next;

  // Solver commit
  logic commit_line_exists;
  logic [LineIndexWidth-1:0] commit_line;
  logic commit_take;
  logic commit_bank;
  logic stage_line_unused;

  // Pacing
  // A beat seen ready in one cycle arrives in the next, so ready looks one
  // cycle ahead and is low in the cycle a beat arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else if (tim_teq_valid) begin
      slot_count_q <= StepWidth'(Steps - 1);
    end else if (slot_count_q != '0) begin
      slot_count_q <= slot_count_q - 1'b1;
    end
  end

  assign slot_open = (slot_count_q == '0) || (slot_count_q == StepWidth'(1));
  assign teq_tim_ready = slot_open && !tim_teq_valid;

  // Window of the arriving beat, newest sample first
  assign beat_line = (NUM_LINES > 1) ? tim_teq_beat.tag[0].line[LineIndexWidth-1:0] : '0;

  // Line context of the beat
  // Selected by compare, so an index past the last line reads zero.
  always_comb begin
    beat_shift = '0;
    for (int i = 0; i < HistoryDepth; i++) begin
      beat_history[i] = '0;
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      if (beat_line == LineIndexWidth'(l)) begin
        beat_shift |= ctl_line_cfg[l].teq_shift;
        for (int i = 0; i < HistoryDepth; i++) begin
          beat_history[i] |= history_q[l][i];
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < WindowDepth; j++) begin
      if (j < SAMPLES_PER_BEAT) begin
        window_next[j] = tim_teq_beat.sample[SAMPLES_PER_BEAT-1-j];
      end else begin
        window_next[j] = beat_history[j-SAMPLES_PER_BEAT];
      end
    end
  end

  // Delay lines
  // A soft reset wins over a beat of the same cycle. That beat was tagged in
  // the old generation and already has its window, and the next one must see
  // a cleared line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        for (int i = 0; i < HistoryDepth; i++) begin
          history_q[l][i] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (ctl_line_cmd[l].soft_reset) begin
          for (int i = 0; i < HistoryDepth; i++) begin
            history_q[l][i] <= '0;
          end
        end else if (tim_teq_valid && (beat_line == LineIndexWidth'(l))) begin
          for (int i = 0; i < HistoryDepth; i++) begin
            history_q[l][i] <= window_next[i];
          end
        end
      end
    end
  end

  // Job capture
  always_ff @(posedge clk) begin
    if (tim_teq_valid) begin
      window_q    <= window_next;
      job_line_q  <= beat_line;
      job_shift_q <= beat_shift;
      for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
        job_bank_q[s] <= tim_teq_beat.tag[s].bank;
      end
    end
  end

  // Step schedule, sample-major then tap group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_step_q   <= '0;
    end else if (tim_teq_valid) begin
      issue_active_q <= 1'b1;
      issue_step_q   <= '0;
    end else if (issue_active_q) begin
      if (issue_step_q == StepWidth'(Steps - 1)) begin
        issue_active_q <= 1'b0;
      end else begin
        issue_step_q <= issue_step_q + 1'b1;
      end
    end
  end

  if (SAMPLES_PER_BEAT > 1) begin : g_sample_steps
    assign issue_sample = issue_step_q[StepWidth-1-:SampleIndexWidth];
  end else begin : g_one_sample
    assign issue_sample = '0;
  end

  // Bank of the issued sample
  always_comb begin
    issue_bank = 1'b0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      if (issue_sample == SampleIndexWidth'(s)) begin
        issue_bank |= job_bank_q[s];
      end
    end
  end

  if (Groups > 1) begin : g_group_steps
    assign issue_group = issue_step_q[GroupWidth-1:0];
  end else begin : g_one_group
    assign issue_group = '0;
  end

  // Sample operands
  // Every step reads fixed window positions, so the feed is an AND-OR of
  // constant-indexed entries.
  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      teq_mac_x[m] = '0;
      for (int k = 0; k < Steps; k++) begin
        if (issue_step_q == StepWidth'(k)) begin
          teq_mac_x[m] |= window_q[(k%Groups)*MULTS+m+SAMPLES_PER_BEAT-1-(k/Groups)];
        end
      end
    end
  end

  // Solver commit
  // The commit goes to the line's inactive bank and only if the job's
  // generation is still the line's. The generation steps a cycle after the
  // soft reset pulse, so the pulse itself also refuses a commit of its cycle.
  assign commit_line_exists = (32'(slv_teq_commit_line) < NUM_LINES);
  assign commit_line = (NUM_LINES > 1) ? slv_teq_commit_line[LineIndexWidth-1:0] : '0;
  assign commit_take = slv_teq_commit && commit_line_exists &&
      (slv_teq_commit_gen == tim_ctl_status[commit_line].gen) &&
      !ctl_line_cmd[commit_line].soft_reset;
  assign commit_bank = !tim_ctl_status[commit_line].active_bank;
  assign stage_line_unused = ^slv_teq_tap_line;

  gmb_teq_coef #(
      .NUM_LINES   (NUM_LINES),
      .MULTS       (MULTS),
      .DRAIN_CYCLES(Latency)
  ) u_coef (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_teq_tbl_valid(ctl_teq_tbl_valid),
      .ctl_tbl_req      (ctl_tbl_req),
      .teq_ctl_tbl_ack  (teq_ctl_tbl_ack),
      .teq_ctl_tbl_rsp  (teq_ctl_tbl_rsp),
      .stage_valid      (slv_teq_tap_valid),
      .stage_index      (slv_teq_tap_index),
      .stage_value      (slv_teq_tap_value),
      .commit_valid     (commit_take),
      .commit_line      (commit_line),
      .commit_bank      (commit_bank),
      .beat_valid       (tim_teq_valid),
      .beat_line        (beat_line),
      .line_busy        (teq_ctl_line_busy),
      .mac_coef_line    (job_line_q),
      .mac_coef_bank    (issue_bank),
      .mac_coef_group   (issue_group),
      .mac_coef_value   (teq_mac_coef)
  );

  gmb_teq_mac #(
      .MULTS           (MULTS),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_mac (
      .clk           (clk),
      .rst_n         (rst_n),
      .teq_mac_valid (issue_active_q),
      .teq_mac_first (issue_group == '0),
      .teq_mac_last  (issue_group == GroupWidth'(Groups - 1)),
      .teq_mac_sample(issue_sample),
      .teq_mac_shift (job_shift_q),
      .teq_mac_x     (teq_mac_x),
      .teq_mac_coef  (teq_mac_coef),
      .mac_teq_valid (mac_teq_valid),
      .mac_teq_sample(mac_teq_sample),
      .mac_teq_result(mac_teq_result)
  );

  // Tags in flight
  assign tag_push_data = tim_teq_beat.tag[SAMPLES_PER_BEAT-1:0];

  assign beat_done = mac_teq_valid && (mac_teq_sample == SampleIndexWidth'(SAMPLES_PER_BEAT - 1));

  gmb_fifo #(
      .WIDTH(TagWidth),
      .DEPTH(TagDepth)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (tim_teq_valid),
      .in_ready (tag_push_ready),
      .in_data  (tag_push_data),
      .out_valid(tag_head_valid),
      .out_ready(beat_done),
      .out_data (tag_head_data),
      .fill     (tag_fill)
  );

  // Output beat
  always_ff @(posedge clk) begin
    if (mac_teq_valid) begin
      out_sample_q[mac_teq_sample] <= mac_teq_result;
    end
  end

  assign tag_head = tag_head_data;

  always_ff @(posedge clk) begin
    if (beat_done) begin
      out_tag_q <= tag_head;
    end
  end

  always_comb begin
    logic [LineIndexWidth-1:0] done_line;
    bank_done_next = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      done_line = (NUM_LINES > 1) ? tag_head[s].line[LineIndexWidth-1:0] : '0;
      if (beat_done && tag_head[s].period_start && tag_head[s].ev_bank) begin
        bank_done_next[done_line] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      bank_done_q <= '0;
    end else begin
      out_valid_q <= beat_done;
      bank_done_q <= bank_done_next;
    end
  end

  always_comb begin
    teq_buf_beat = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      teq_buf_beat.tag[s]    = out_tag_q[s];
      teq_buf_beat.sample[s] = out_sample_q[s];
    end
  end

  assign teq_buf_valid     = out_valid_q;
  assign teq_ctl_bank_done = bank_done_q;

  // The tag FIFO is sized for the beats in flight, and its checker watches
  // both ends, so its status needs no use here.
  logic unused_tag_status;
  assign unused_tag_status = ^{tag_push_ready, tag_head_valid, tag_fill};

  // Register fields and commands that belong to other units
  logic unused_line_inputs;
  assign unused_line_inputs = ^{ctl_line_cfg, ctl_line_cmd};

  // The line card leaves the second sample slot empty
  if (SAMPLES_PER_BEAT < SamplesPerBeatMax) begin : g_unused_slot
    logic unused_beat_slot;
    assign unused_beat_slot = ^{
      tim_teq_beat.tag[SamplesPerBeatMax-1:SAMPLES_PER_BEAT],
      tim_teq_beat.sample[SamplesPerBeatMax-1:SAMPLES_PER_BEAT]
    };
  end

endmodule
