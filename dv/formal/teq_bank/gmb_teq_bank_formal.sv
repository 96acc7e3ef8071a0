// Proof harness for the TEQ bank in use

module gmb_teq_bank_formal
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned MULTS = 8,
    parameter bit CHECK_DONE = 0,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1,
    localparam int unsigned SampleIndexWidth = (SAMPLES_PER_BEAT > 1) ? $clog2(SAMPLES_PER_BEAT) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic         tim_teq_valid,
    input gmb_in_beat_t tim_teq_beat,

    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    input gmb_line_cfg_t [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t [NUM_LINES-1:0] ctl_line_cmd,

    input logic         ctl_teq_tbl_valid,
    input gmb_tbl_req_t ctl_tbl_req,

    input logic                    slv_teq_tap_valid,
    input logic [   LineWidth-1:0] slv_teq_tap_line,
    input logic [ TeqTapWidth-1:0] slv_teq_tap_index,
    input logic [TeqCoefWidth-1:0] slv_teq_tap_value,
    input logic                    slv_teq_commit,
    input logic [   LineWidth-1:0] slv_teq_commit_line,
    input logic [    GenWidth-1:0] slv_teq_commit_gen
);

  logic                          teq_tim_ready;
  logic                          teq_buf_valid;
  gmb_teq_beat_t                 teq_buf_beat;
  logic          [NUM_LINES-1:0] teq_ctl_bank_done;
  logic                          teq_ctl_tbl_ack;
  gmb_tbl_rsp_t                  teq_ctl_tbl_rsp;

  gmb_teq #(
      .NUM_LINES       (NUM_LINES),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
      .MULTS           (MULTS)
  ) u_teq (
      .clk                (clk),
      .rst_n              (rst_n),
      .tim_teq_valid      (tim_teq_valid),
      .teq_tim_ready      (teq_tim_ready),
      .tim_teq_beat       (tim_teq_beat),
      .ctl_line_cfg       (ctl_line_cfg),
      .ctl_line_cmd       (ctl_line_cmd),
      .tim_ctl_status     (tim_ctl_status),
      .teq_buf_valid      (teq_buf_valid),
      .teq_buf_beat       (teq_buf_beat),
      .teq_ctl_bank_done  (teq_ctl_bank_done),
      .ctl_teq_tbl_valid  (ctl_teq_tbl_valid),
      .ctl_tbl_req        (ctl_tbl_req),
      .teq_ctl_tbl_ack    (teq_ctl_tbl_ack),
      .teq_ctl_tbl_rsp    (teq_ctl_tbl_rsp),
      .slv_teq_tap_valid  (slv_teq_tap_valid),
      .slv_teq_tap_line   (slv_teq_tap_line),
      .slv_teq_tap_index  (slv_teq_tap_index),
      .slv_teq_tap_value  (slv_teq_tap_value),
      .slv_teq_commit     (slv_teq_commit),
      .slv_teq_commit_line(slv_teq_commit_line),
      .slv_teq_commit_gen (slv_teq_commit_gen)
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

  // Timing stage contract
  // The timing stage set proves these: a beat goes out only on ready and
  // carries one line, a period has at least two samples, a line's bank
  // changes only at a period start, and the status shows the bank of the
  // line's last beat.
  logic                 ready_q;
  logic [NUM_LINES-1:0] bank_q;
  logic [NUM_LINES-1:0] start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= teq_tim_ready;
    end
  end

  always_comb begin
    if (tim_teq_valid) begin
      assume (ready_q);
      assume (32'(tim_teq_beat.tag[0].line) < NUM_LINES);
      for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
        assume (tim_teq_beat.tag[s].line == tim_teq_beat.tag[0].line);
      end
    end
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_contract
    logic beat_here;
    logic bank_running;

    assign beat_here = tim_teq_valid && 32'(tim_teq_beat.tag[0].line) == l;

    logic start_running;

    always_comb begin
      bank_running  = bank_q[l];
      start_running = start_q[l];
      for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
        if (beat_here) begin
          assume (!(start_running && tim_teq_beat.tag[s].period_start));
          start_running = tim_teq_beat.tag[s].period_start;
          if (!tim_teq_beat.tag[s].period_start) begin
            assume (tim_teq_beat.tag[s].bank == bank_running);
          end else begin
            assume (tim_teq_beat.tag[s].bank == (bank_running ^ tim_teq_beat.tag[s].ev_bank));
          end
          bank_running = tim_teq_beat.tag[s].bank;
        end
      end
      assume (tim_ctl_status[l].active_bank == bank_running);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[l]  <= 1'b0;
        start_q[l] <= 1'b0;
      end else begin
        bank_q[l]  <= bank_running;
        start_q[l] <= start_running;
      end
    end
  end

  // Bank switches on their way through the TEQ
  // Control starts no solver job while a switch is pending or has not yet
  // passed the TEQ, and refuses a switch while a job is in flight, so a
  // commit never meets a switch. The TEQ reports a switch as passed a fixed
  // latency after its first sample came in.
  localparam int unsigned Latency = (TeqTapsMax / MULTS) * SAMPLES_PER_BEAT + $clog2(MULTS) + 7;

  logic [NUM_LINES-1:0] switch_enters;
  logic [NUM_LINES-1:0] switch_delay_q[Latency];
  logic [NUM_LINES-1:0] switch_recent;

  always_comb begin
    switch_enters = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      if (tim_teq_valid && tim_teq_beat.tag[s].period_start && tim_teq_beat.tag[s].ev_bank) begin
        switch_enters[tim_teq_beat.tag[s].line[LineIndexWidth-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Latency; i++) begin
        switch_delay_q[i] <= '0;
      end
    end else begin
      switch_delay_q[0] <= switch_enters;
      for (int i = 1; i < Latency; i++) begin
        switch_delay_q[i] <= switch_delay_q[i-1];
      end
    end
  end

  always_comb begin
    switch_recent = switch_enters;
    for (int i = 0; i < Latency - 1; i++) begin
      switch_recent |= switch_delay_q[i];
    end
  end

  if (CHECK_DONE) begin : g_done
    a_bank_done_latency :
    assert property (@(posedge clk) !rst_n || teq_ctl_bank_done == switch_delay_q[Latency-1]);
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_switch
    always_comb begin
      if (slv_teq_commit && 32'(slv_teq_commit_line) == l) begin
        assume (!tim_ctl_status[l].bank_pending && !switch_recent[l]);
      end
    end
  end

  // Tags of the beat in work
  gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0] job_tag_q;
  gmb_sample_tag_t                        issue_tag;
  logic                                   issue_first;

  always_ff @(posedge clk) begin
    if (tim_teq_valid) begin
      job_tag_q <= tim_teq_beat.tag[SAMPLES_PER_BEAT-1:0];
    end
  end

  always_comb begin
    issue_tag = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      if (u_teq.issue_sample == SampleIndexWidth'(s)) begin
        issue_tag = job_tag_q[s];
      end
    end
  end

  assign issue_first = u_teq.issue_active_q && (u_teq.issue_group == '0);

  if (!CHECK_DONE) begin : g_bank
    // Every multiply step reads the taps of its own sample's line and bank
    a_step_bank :
    assert property (@(posedge clk) !rst_n || !u_teq.issue_active_q ||
        (u_teq.issue_bank == issue_tag.bank &&
         32'(u_teq.job_line_q) == 32'(issue_tag.line)));

    // Per line, the bank read changes only at a sample that starts a period
    logic [NUM_LINES-1:0] used_q;
    logic [NUM_LINES-1:0] used_bank_q;

    for (genvar l = 0; l < NUM_LINES; l++) begin : g_used
      logic issue_here;

      assign issue_here = issue_first && 32'(u_teq.job_line_q) == l;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          used_q[l]      <= 1'b0;
          used_bank_q[l] <= 1'b0;
        end else if (issue_here) begin
          used_q[l]      <= 1'b1;
          used_bank_q[l] <= u_teq.issue_bank;
        end
      end

      // Helper: with no sample of the line waiting in the TEQ, the last bank
      // read is the last bank that came in
      a_used_is_last_in :
      assert property (@(posedge clk) !rst_n ||
          (u_teq.issue_active_q && 32'(u_teq.job_line_q) == l) || !used_q[l] ||
          used_bank_q[l] == bank_q[l]);

      a_job_is_last_in :
      assert property (@(posedge clk) !rst_n ||
          !(u_teq.issue_active_q && 32'(u_teq.job_line_q) == l) ||
          job_tag_q[SAMPLES_PER_BEAT-1].bank == bank_q[l]);

      a_bank_changes_at_period_start :
      assert property (@(posedge clk) !rst_n || !issue_here || !used_q[l] ||
          u_teq.issue_bank == used_bank_q[l] || issue_tag.period_start);
    end

    // A commit writes a bank that no sample of the line in the TEQ uses
    logic commit_job_clash;
    logic commit_beat_clash;

    always_comb begin
      commit_job_clash  = 1'b0;
      commit_beat_clash = 1'b0;
      for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
        if (u_teq.issue_active_q && 32'(u_teq.issue_sample) <= s &&
            job_tag_q[s].line == slv_teq_commit_line &&
            job_tag_q[s].bank == u_teq.commit_bank) begin
          commit_job_clash = 1'b1;
        end
        if (tim_teq_valid && tim_teq_beat.tag[s].line == slv_teq_commit_line &&
            tim_teq_beat.tag[s].bank == u_teq.commit_bank) begin
          commit_beat_clash = 1'b1;
        end
      end
    end

    a_commit_bank_idle :
    assert property (@(posedge clk) !rst_n || !u_teq.commit_take ||
        (!commit_job_clash && !commit_beat_clash));
  end

endmodule
