// Proof harness for the framer buffer write side

module gmb_frm_write_formal
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    parameter  int unsigned LOG2N_MAX        = 2,
    localparam int unsigned PtrWidth         = LOG2N_MAX,
    localparam int unsigned WordsWidth       = LOG2N_MAX + 1,
    localparam int unsigned BufAddrWidth     = $clog2(NUM_LINES << LOG2N_MAX),
    localparam int unsigned CountWidth       = LOG2N_MAX + 2
) (
    input logic clk,
    input logic rst_n,

    input logic          teq_buf_valid,
    input gmb_teq_beat_t teq_buf_beat,

    input logic [NUM_LINES-1:0] ctl_buf_soft_reset,
    input logic [NUM_LINES-1:0] que_wr_full,

    input gmb_buf_release_t rd_wr_sent,
    input gmb_buf_release_t rd_wr_skipped,

    input logic [NUM_LINES-1:0] line_restart,
    input logic                 token_pick
);

  localparam logic [WordsWidth-1:0] RegionWords = WordsWidth'(1) << LOG2N_MAX;

  logic         [   NUM_LINES-1:0] wr_que_open;
  logic                            wr_que_busy;
  logic                            wr_que_commit_valid;
  gmb_desc_t                       wr_que_commit_desc;
  logic                            wr_ram_write_s1;
  logic         [BufAddrWidth-1:0] wr_ram_addr_s1;
  logic         [BufWordWidth-1:0] wr_ram_data_s1;
  logic                            wr_ctl_commit_valid_s2;
  logic         [   LineWidth-1:0] wr_ctl_commit_line_s2;
  gmb_sym_tag_t                    wr_ctl_commit_tag_s2;
  logic         [   NUM_LINES-1:0] wr_ctl_drop;

  gmb_frm_buffer_write #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .teq_buf_valid         (teq_buf_valid),
      .teq_buf_beat          (teq_buf_beat),
      .ctl_buf_soft_reset    (ctl_buf_soft_reset),
      .que_wr_full           (que_wr_full),
      .wr_que_open           (wr_que_open),
      .wr_que_busy           (wr_que_busy),
      .wr_que_commit_valid   (wr_que_commit_valid),
      .wr_que_commit_desc    (wr_que_commit_desc),
      .rd_wr_sent            (rd_wr_sent),
      .rd_wr_skipped         (rd_wr_skipped),
      .wr_ram_write_s1       (wr_ram_write_s1),
      .wr_ram_addr_s1        (wr_ram_addr_s1),
      .wr_ram_data_s1        (wr_ram_data_s1),
      .wr_ctl_commit_valid_s2(wr_ctl_commit_valid_s2),
      .wr_ctl_commit_line_s2 (wr_ctl_commit_line_s2),
      .wr_ctl_commit_tag_s2  (wr_ctl_commit_tag_s2),
      .wr_ctl_drop           (wr_ctl_drop)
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

  // Beats from the TEQ
  // A beat carries one line, beats come at most every other cycle, and the
  // line card leaves the second slot empty.
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= teq_buf_valid;
    end
  end

  always_comb begin
    if (teq_buf_valid) begin
      assume (32'(teq_buf_beat.tag[0].line) < NUM_LINES);
      assume (!valid_q);
      if (SAMPLES_PER_BEAT > 1) begin
        assume (teq_buf_beat.tag[1].line == teq_buf_beat.tag[0].line);
      end else begin
        assume (teq_buf_beat.tag[1] == '0);
      end
    end
  end

  // Line restarts
  // A run is cut short only after the timing stage restarted the line, by a
  // soft reset or a disable and enable. Each of these takes a register
  // write, so we let them come at most every fourth cycle.
  localparam int unsigned GapWidth = 2;

  logic [NUM_LINES-1:0][GapWidth-1:0] restart_gap_q;
  logic [NUM_LINES-1:0]               restart_any;

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_restart
    assign restart_any[l] = line_restart[l] || ctl_buf_soft_reset[l];

    always_comb begin
      if (restart_any[l]) begin
        assume (restart_gap_q[l] == '1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_gap_q[l] <= '1;
      end else if (restart_any[l]) begin
        restart_gap_q[l] <= '0;
      end else if (restart_gap_q[l] != '1) begin
        restart_gap_q[l] <= restart_gap_q[l] + 1'b1;
      end
    end
  end

  // Kept samples of a line come in runs of N from a first to a last kept
  // sample, all of one size. After a restart a new first sample may cut a
  // run short, and samples of the old run may trail a soft reset.
  typedef struct packed {
    logic                  running;
    logic                  restarted;
    logic [CountWidth-1:0] count;
    logic [Log2nWidth-1:0] log2n;
  } run_t;

  run_t [NUM_LINES-1:0] run_q;
  run_t [NUM_LINES-1:0] run_next;

  always_comb begin
    run_t            run;
    gmb_sample_tag_t tag;
    run_next = run_q;
    run      = '0;
    tag      = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      run = run_q[l];
      for (int s = 0; s < SamplesPerBeatMax; s++) begin
        tag = teq_buf_beat.tag[s];
        if (teq_buf_valid && 32'(tag.line) == l) begin
          if (!tag.keep) begin
            assume (!tag.first_kept && !tag.last_kept);
          end else if (tag.first_kept) begin
            assume (tag.log2n >= Log2nWidth'(1) && tag.log2n <= Log2nWidth'(LOG2N_MAX));
            assume (!run.running || run.restarted);
            run.restarted = 1'b0;
            run.running = 1'b1;
            run.count = CountWidth'(1);
            run.log2n = tag.log2n;
          end else begin
            assume (run.running && tag.log2n == run.log2n);
            run.count = run.count + 1'b1;
          end
          if (tag.keep) begin
            assume (tag.last_kept == (run.count == (CountWidth'(1) << run.log2n)));
            if (tag.last_kept) begin
              run.running = 1'b0;
            end
          end
        end
      end
      if (restart_any[l]) begin
        run.restarted = 1'b1;
      end
      run_next[l] = run;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      run_q <= run_next;
    end
  end

  // Serializer: every kept sample reaches the line stage once, in order
  localparam int unsigned QueueWidth = 3;

  typedef struct packed {
    logic [LineWidth-1:0]   line;
    logic                   first;
    logic                   last;
    logic [Log2nWidth-1:0]  log2n;
    logic [TeqOutWidth-1:0] value;
  } kept_t;

  function automatic kept_t kept_of(input gmb_teq_beat_t beat, input int unsigned slot);
    kept_t kept;
    kept.line  = beat.tag[slot].line;
    kept.first = beat.tag[slot].first_kept;
    kept.last  = beat.tag[slot].last_kept;
    kept.log2n = beat.tag[slot].log2n;
    kept.value = beat.sample[slot];
    return kept;
  endfunction

  logic  [QueueWidth-1:0] pending_q;
  logic  [QueueWidth-1:0] arrivals;
  logic                   stage_valid;
  kept_t                  stage_sample;
  logic                   token_valid_q;
  logic  [QueueWidth-1:0] token_ahead_q;
  kept_t                  token_q;

  assign arrivals = QueueWidth'(teq_buf_valid && teq_buf_beat.tag[0].keep) +
      QueueWidth'(teq_buf_valid && teq_buf_beat.tag[1].keep);
  kept_t spill_sample;

  assign spill_sample = '{
          line: u_write.spill_q.line,
          first: u_write.spill_q.first,
          last: u_write.spill_q.last,
          log2n: u_write.spill_q.log2n,
          value: u_write.spill_q.value
      };
  assign stage_valid = u_write.sample_valid_s1;
  assign stage_sample = '{
          line: u_write.sample_s1.line,
          first: u_write.sample_s1.first,
          last: u_write.sample_s1.last,
          log2n: u_write.sample_s1.log2n,
          value: u_write.sample_s1.value
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + arrivals - QueueWidth'(stage_valid);
    end
  end

  // Tracked kept sample
  logic token_take_first;
  logic token_take_second;
  logic token_leaves;

  assign token_take_first = !token_valid_q && token_pick && teq_buf_valid &&
      teq_buf_beat.tag[0].keep;
  assign token_take_second = !token_valid_q && !token_pick && teq_buf_valid &&
      teq_buf_beat.tag[1].keep;
  assign token_leaves = token_valid_q && stage_valid && token_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_ahead_q <= '0;
    end else if (token_leaves) begin
      token_valid_q <= 1'b0;
    end else if (token_take_first || token_take_second) begin
      token_valid_q <= 1'b1;
      token_ahead_q <= pending_q - QueueWidth'(stage_valid) +
          QueueWidth'(token_take_second && teq_buf_beat.tag[0].keep);
    end else if (token_valid_q && stage_valid) begin
      token_ahead_q <= token_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (token_take_first) begin
      token_q <= kept_of(teq_buf_beat, 0);
    end else if (token_take_second) begin
      token_q <= kept_of(teq_buf_beat, 1);
    end
  end

  a_stage_in_time :
  assert property (@(posedge clk) !rst_n ||
      pending_q == QueueWidth'(stage_valid) + QueueWidth'(u_write.spill_valid_q));

  a_stage_in_order :
  assert property (@(posedge clk) !rst_n || !token_leaves || stage_sample == token_q);

  a_token_ahead :
  assert property (@(posedge clk) !rst_n || !token_valid_q || token_ahead_q < pending_q);

  a_token_spilled :
  assert property (@(posedge clk) !rst_n || !token_valid_q || token_ahead_q == '0 ||
      spill_sample == token_q);

  // Line model at the line stage
  // A first sample opens the symbol if the line's region has room for it and
  // the queue has room, and the symbol's words then go to consecutive
  // addresses from where the last committed symbol ended.
  typedef struct packed {
    logic                       open;
    logic [CountWidth-1:0]      count;
    logic [Log2nWidth-1:0]      log2n;
    logic [PtrWidth-1:0]        base;
    logic [PtrWidth-1:0]        commit_end;
    logic [WordsWidth-1:0]      committed;
    logic [TeqOutWidth-1:0]     even;
    logic [2:0]                 committed_count;
    logic [3:0][Log2nWidth-1:0] committed_log2n;
    logic [2:0]                 drops;
  } line_model_t;

  function automatic logic [WordsWidth-1:0] words_of(input logic [Log2nWidth-1:0] log2n);
    return WordsWidth'(1) << (log2n - Log2nWidth'(1));
  endfunction

  line_model_t [   NUM_LINES-1:0] model_q;
  line_model_t [   NUM_LINES-1:0] model_next;
  logic                           expect_write;
  logic        [BufAddrWidth-1:0] expect_addr;
  logic        [BufWordWidth-1:0] expect_data;
  logic                           expect_commit;
  logic        [  Log2nWidth-1:0] expect_commit_log2n;
  logic                           error_release;

  always_comb begin
    line_model_t                  model;
    logic                         admit;
    logic        [           1:0] releases;
    logic        [Log2nWidth-1:0] size;

    model_next          = model_q;
    expect_write        = 1'b0;
    expect_addr         = '0;
    expect_data         = '0;
    expect_commit       = 1'b0;
    expect_commit_log2n = '0;
    error_release       = 1'b0;
    model               = '0;
    admit               = 1'b0;
    releases            = '0;
    size                = '0;

    for (int l = 0; l < NUM_LINES; l++) begin
      model = model_q[l];

      if (stage_valid && 32'(stage_sample.line) == l) begin
        if (stage_sample.first) begin
          admit = (RegionWords - model.committed >= words_of(stage_sample.log2n)) &&
              !que_wr_full[l];
          model.drops = model.drops + 3'(model.open) + 3'(!admit);
          model.open = admit;
          model.count = CountWidth'(1);
          model.log2n = stage_sample.log2n;
          model.base = model.commit_end;
          model.even = stage_sample.value;
        end else if (model.open) begin
          model.count = model.count + 1'b1;
          if (!model.count[0]) begin
            expect_write = 1'b1;
            expect_addr = BufAddrWidth'({
              stage_sample.line, PtrWidth'(model.base + PtrWidth'(model.count >> 1) - 1'b1)
            });
            expect_data = {stage_sample.value, model.even};
          end else begin
            model.even = stage_sample.value;
          end
          if (stage_sample.last) begin
            expect_commit = 1'b1;
            expect_commit_log2n = stage_sample.log2n;
            model.open = 1'b0;
            model.commit_end = model.commit_end + PtrWidth'(words_of(stage_sample.log2n));
            model.committed = model.committed + words_of(stage_sample.log2n);
            model.committed_log2n[model.committed_count[1:0]] = stage_sample.log2n;
            model.committed_count = model.committed_count + 1'b1;
          end
        end
      end

      if (ctl_buf_soft_reset[l]) begin
        model.drops = model.drops + 3'(model.open);
        model.open  = 1'b0;
      end

      // Space given back in commit order
      releases = 2'(rd_wr_sent.valid && !rd_wr_sent.ref_sym && 32'(rd_wr_sent.line) == l) +
          2'(rd_wr_skipped.valid && !rd_wr_skipped.ref_sym && 32'(rd_wr_skipped.line) == l);
      for (int r = 0; r < 2; r++) begin
        if (32'(releases) > r) begin
          size = (r == 0 && !(rd_wr_sent.valid && !rd_wr_sent.ref_sym &&
                              32'(rd_wr_sent.line) == l)) ? rd_wr_skipped.log2n :
              (r == 0) ? rd_wr_sent.log2n : rd_wr_skipped.log2n;
          if (model.committed_count == '0 || size != model.committed_log2n[0]) begin
            error_release = 1'b1;
          end
          model.committed = model.committed - words_of(size);
          model.committed_log2n = model.committed_log2n >> Log2nWidth;
          model.committed_count = model.committed_count - 1'b1;
        end
      end

      model_next[l] = model;
    end
  end

  // The read side gives back only committed symbols, oldest first
  always_comb begin
    assume (!error_release);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
    end else begin
      model_q <= model_next;
    end
  end

  // Every word of an admitted symbol is written once where it belongs, and
  // nothing else is written
  a_ram_write :
  assert property (@(posedge clk) !rst_n || wr_ram_write_s1 == expect_write);

  a_ram_word :
  assert property (@(posedge clk) !rst_n || !expect_write ||
      (wr_ram_addr_s1 == expect_addr && wr_ram_data_s1 == expect_data));

  // A symbol commits once, at its last sample, and only if it was admitted
  a_commit :
  assert property (@(posedge clk) !rst_n || wr_que_commit_valid == expect_commit);

  a_commit_desc :
  assert property (@(posedge clk) !rst_n || !expect_commit ||
      (wr_que_commit_desc.line == stage_sample.line &&
       wr_que_commit_desc.log2n == expect_commit_log2n &&
       !wr_que_commit_desc.tag.ref_sym));

  // Every refused or abandoned symbol is counted once
  logic [NUM_LINES-1:0][2:0] pulses_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulses_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        pulses_q[l] <= pulses_q[l] + 3'(wr_ctl_drop[l]);
      end
    end
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    a_drops_counted :
    assert property (@(posedge clk) !rst_n ||
        3'(model_q[l].drops - pulses_q[l] - 3'(wr_ctl_drop[l])) == 3'(u_write.drop_owed_q[l]));

    a_open_state :
    assert property (@(posedge clk) !rst_n || wr_que_open[l] == model_q[l].open);

    a_free_words :
    assert property (@(posedge clk) !rst_n ||
        u_write.free_words_q[l] == RegionWords - model_q[l].committed);

    // Helpers that make the proof inductive
    int unsigned committed_sum;

    always_comb begin
      committed_sum = 0;
      for (int i = 0; i < 4; i++) begin
        if (i < 32'(model_q[l].committed_count)) begin
          committed_sum = committed_sum + 32'(words_of(model_q[l].committed_log2n[i]));
        end
      end
    end

    logic [QueueWidth-1:0] pending_here;

    assign pending_here = (32'(stage_sample.line) == l) ?
        QueueWidth'(stage_valid) + QueueWidth'(u_write.spill_valid_q) :
        QueueWidth'(u_write.spill_valid_q && 32'(spill_sample.line) == l);

    logic stage_here;
    logic spill_here;
    logic first_pending;

    assign stage_here = stage_valid && 32'(stage_sample.line) == l;
    assign spill_here = u_write.spill_valid_q && 32'(spill_sample.line) == l;
    assign first_pending = (stage_here && stage_sample.first) || (spill_here && spill_sample.first);

    a_model_follows_run :
    assert property (@(posedge clk) !rst_n || !model_q[l].open || (
        model_q[l].count >= CountWidth'(1) && (first_pending || (
        run_q[l].log2n == model_q[l].log2n &&
        run_q[l].count == model_q[l].count + CountWidth'(pending_here))) &&
        (run_q[l].running || run_q[l].count == (CountWidth'(1) << run_q[l].log2n))));

    a_pending_follows_run :
    assert property (@(posedge clk) !rst_n || (
        (!stage_here || (spill_here && spill_sample.first) || stage_sample.log2n == run_q[l].log2n) &&
        (!spill_here || spill_sample.log2n == run_q[l].log2n) &&
        (!stage_here || !spill_here || !stage_sample.last || spill_sample.first) &&
        (!spill_here || !spill_sample.last || !run_q[l].running) &&
        (!stage_here || spill_here || !stage_sample.last || !run_q[l].running) &&
        (run_q[l].count == '0 ||
         (run_q[l].log2n >= Log2nWidth'(1) && run_q[l].log2n <= Log2nWidth'(LOG2N_MAX))) &&
        (!run_q[l].running || run_q[l].count != '0) &&
        (!run_q[l].running || run_q[l].count < (CountWidth'(1) << run_q[l].log2n)) &&
        run_q[l].count <= (CountWidth'(1) << run_q[l].log2n)));

    a_drops_owed_bound :
    assert property (@(posedge clk) !rst_n || u_write.drop_owed_q[l] <= 2'd2);

    a_model_committed :
    assert property (@(posedge clk) !rst_n || (
        committed_sum == 32'(model_q[l].committed) &&
        (!model_q[l].open || (
            model_q[l].log2n >= Log2nWidth'(1) && model_q[l].log2n <= Log2nWidth'(LOG2N_MAX) &&
            model_q[l].count < (CountWidth'(1) << model_q[l].log2n) &&
            model_q[l].committed + words_of(
        model_q[l].log2n
    ) <= RegionWords))));

    for (genvar i = 0; i < 4; i++) begin : g_committed
      a_model_committed_size :
      assert property (@(posedge clk) !rst_n || 32'(model_q[l].committed_count) <= i || (
          model_q[l].committed_log2n[i] >= Log2nWidth'(1) &&
          model_q[l].committed_log2n[i] <= Log2nWidth'(LOG2N_MAX)));
    end

    a_model_pointers :
    assert property (@(posedge clk) !rst_n || (
        u_write.commit_ptr_q[l] == model_q[l].commit_end &&
        model_q[l].committed <= RegionWords &&
        model_q[l].committed_count <= 3'd4 &&
        (!model_q[l].open || (
            model_q[l].base == model_q[l].commit_end &&
            u_write.write_ptr_q[l] == PtrWidth'(model_q[l].base + PtrWidth'(model_q[l].count >> 1)) &&
            u_write.hold_valid_q[l] == model_q[l].count[0] &&
            (!model_q[l].count[0] || u_write.hold_q[l] == model_q[l].even)))));
  end

endmodule
