// Framer buffer write side
//
// Kept samples are handled one per cycle, so the second sample of a CPE beat
// waits a cycle in a spill register. Each line holds its even sample until the
// odd partner arrives and then writes the pair as one word. A symbol is
// admitted at its first kept sample if its region has room and the line is
// below its committed limit, and it is committed at its last kept sample.

module gmb_frm_buffer_write
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter  int unsigned NUM_LINES    = 1,
    parameter  int unsigned LOG2N_MAX    = 14,
    localparam int unsigned PtrWidth     = LOG2N_MAX,
    localparam int unsigned WordsWidth   = LOG2N_MAX + 1,
    localparam int unsigned BufAddrWidth = $clog2(NUM_LINES << LOG2N_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic          teq_buf_valid,
    input gmb_teq_beat_t teq_buf_beat,

    input logic [NUM_LINES-1:0] ctl_buf_soft_reset,

    // Commit queue
    input  logic      [NUM_LINES-1:0] que_wr_full,
    output logic      [NUM_LINES-1:0] wr_que_open,
    output logic                      wr_que_busy,
    output logic                      wr_que_commit_valid,
    output gmb_desc_t                 wr_que_commit_desc,

    // Space given back by the read side
    input gmb_buf_release_t rd_wr_sent,
    input gmb_buf_release_t rd_wr_skipped,

    // Buffer RAM write, registered at the RAM port
    output logic                    wr_ram_write_s1,
    output logic [BufAddrWidth-1:0] wr_ram_addr_s1,
    output logic [BufWordWidth-1:0] wr_ram_data_s1,

    // Control
    output logic                         wr_ctl_commit_valid_s2,
    output logic         [LineWidth-1:0] wr_ctl_commit_line_s2,
    output gmb_sym_tag_t                 wr_ctl_commit_tag_s2,
    output logic         [NUM_LINES-1:0] wr_ctl_drop
);

  localparam logic [WordsWidth-1:0] RegionWords = WordsWidth'(1) << LOG2N_MAX;
  localparam int unsigned SlotSecond = 1;
  localparam int unsigned DropOwedWidth = 2;

  typedef struct packed {
    logic [LineWidth-1:0]   line;
    logic                   first;
    logic                   last;
    logic [Log2nWidth-1:0]  log2n;
    logic [EpochWidth-1:0]  epoch;
    logic [GenWidth-1:0]    gen;
    logic [SeqWidth-1:0]    seq;
    logic [TeqOutWidth-1:0] value;
  } kept_sample_t;

  function automatic kept_sample_t slot_sample(input gmb_teq_beat_t beat, input int unsigned slot);
    kept_sample_t sample;
    sample.line  = beat.tag[slot].line;
    sample.first = beat.tag[slot].first_kept;
    sample.last  = beat.tag[slot].last_kept;
    sample.log2n = beat.tag[slot].log2n;
    sample.epoch = beat.tag[slot].epoch;
    sample.gen   = beat.tag[slot].gen;
    sample.seq   = beat.tag[slot].seq;
    sample.value = beat.sample[slot];
    return sample;
  endfunction

  function automatic logic [WordsWidth-1:0] symbol_words(input logic [Log2nWidth-1:0] log2n);
    return WordsWidth'(1) << (log2n - Log2nWidth'(1));
  endfunction

  function automatic logic [WordsWidth-1:0] released_words(input gmb_buf_release_t release_info,
                                                           input logic [LineWidth-1:0] line);
    if (release_info.valid && !release_info.ref_sym && release_info.line == line) begin
      return symbol_words(release_info.log2n);
    end
    return '0;
  endfunction

  logic                                              take_first;
  logic                                              take_second;
  logic                                              spill_valid_q;
  kept_sample_t                                      spill_q;
  logic                                              sample_valid_s1;
  kept_sample_t                                      sample_s1;
  kept_sample_t                                      sample_next;

  // Line state
  logic         [  NUM_LINES-1:0]                    open_q;
  logic         [  NUM_LINES-1:0]                    hold_valid_q;
  logic         [  NUM_LINES-1:0][  TeqOutWidth-1:0] hold_q;
  logic         [  NUM_LINES-1:0][     PtrWidth-1:0] write_ptr_q;
  logic         [  NUM_LINES-1:0][     PtrWidth-1:0] commit_ptr_q;
  logic         [  NUM_LINES-1:0][   WordsWidth-1:0] free_words_q;
  logic         [  NUM_LINES-1:0][DropOwedWidth-1:0] drop_owed_q;

  logic         [  NUM_LINES-1:0]                    line_pair;
  logic         [  NUM_LINES-1:0]                    line_commit;
  logic                                              pair_any;
  logic         [TeqOutWidth-1:0]                    pair_even;
  logic         [   PtrWidth-1:0]                    pair_ptr;

  // Sample serializer
  // Samples that are not kept are dropped here. A second kept sample of the
  // same beat is spilled, which relies on two-sample beats being at least two
  // cycles apart.
  assign take_first  = teq_buf_valid && teq_buf_beat.tag[0].keep;
  assign take_second = teq_buf_valid && teq_buf_beat.tag[SlotSecond].keep;

  always_comb begin
    if (spill_valid_q) begin
      sample_next = spill_q;
    end else if (take_first) begin
      sample_next = slot_sample(teq_buf_beat, 0);
    end else begin
      sample_next = slot_sample(teq_buf_beat, SlotSecond);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_valid_q <= 1'b0;
    end else if (spill_valid_q || take_first) begin
      spill_valid_q <= take_first && take_second;
    end
  end

  always_ff @(posedge clk) begin
    if (take_first && take_second) begin
      spill_q <= slot_sample(teq_buf_beat, SlotSecond);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
    end else begin
      sample_valid_s1 <= spill_valid_q || take_first || take_second;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_valid_q || take_first || take_second) begin
      sample_s1 <= sample_next;
    end
  end

  // Per-line admission, pairing and commit
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    logic                   hit;
    logic                   first;
    logic                   room;
    logic                   admit;
    logic                   refuse;
    logic                   abandon;
    logic                   active;
    logic                   hold;
    logic                   open_next;
    logic                   soft_abandon;
    logic                   soft_reset;
    logic [   PtrWidth-1:0] commit_ptr_next;
    logic [DropOwedWidth:0] drops_due;

    assign soft_reset = ctl_buf_soft_reset[l];
    assign hit = sample_valid_s1 && (sample_s1.line == LineWidth'(l));
    assign first = hit && sample_s1.first;
    assign room = free_words_q[l] >= symbol_words(sample_s1.log2n);
    assign admit = first && room && !que_wr_full[l];
    assign refuse = first && !admit;
    assign abandon = first && open_q[l];

    // A first kept sample opens the symbol, otherwise the line must be open
    assign active = first ? admit : open_q[l];
    assign line_pair[l] = hit && active && !first && hold_valid_q[l];
    assign hold = hit && active && !line_pair[l];
    assign line_commit[l] = line_pair[l] && sample_s1.last;
    assign open_next = active && !line_commit[l];
    assign soft_abandon = soft_reset && open_next;

    assign commit_ptr_next = line_commit[l] ? write_ptr_q[l] + 1'b1 : commit_ptr_q[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[l] <= 1'b0;
      end else if (hit || soft_reset) begin
        open_q[l] <= open_next && !soft_reset;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[l] <= 1'b0;
      end else if (hit || soft_reset) begin
        hold_valid_q[l] <= hold && !soft_reset;
      end
    end

    always_ff @(posedge clk) begin
      if (hold) begin
        hold_q[l] <= sample_s1.value;
      end
    end

    // A first kept sample or a soft reset rewinds to the committed end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q[l] <= '0;
      end else if (first || soft_reset) begin
        write_ptr_q[l] <= commit_ptr_next;
      end else if (line_pair[l]) begin
        write_ptr_q[l] <= write_ptr_q[l] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_ptr_q[l] <= '0;
      end else if (line_commit[l]) begin
        commit_ptr_q[l] <= commit_ptr_next;
      end
    end

    // Free words count everything but committed data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_words_q[l] <= RegionWords;
      end else if (line_commit[l] || rd_wr_sent.valid || rd_wr_skipped.valid) begin
        free_words_q[l] <= free_words_q[l] - (line_commit[l] ? symbol_words(sample_s1.log2n) : '0) +
            released_words(rd_wr_sent, LineWidth'(l)) +
            released_words(rd_wr_skipped, LineWidth'(l));
      end
    end

    // Drop pulses
    // An abandon and a refusal can meet in one sample, so drops are owed and
    // paid one pulse per cycle.
    assign drops_due = (DropOwedWidth + 1)'(drop_owed_q[l])
        + (DropOwedWidth + 1)'(abandon)
        + (DropOwedWidth + 1)'(refuse)
        + (DropOwedWidth + 1)'(soft_abandon);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ctl_drop[l] <= 1'b0;
      end else begin
        wr_ctl_drop[l] <= (drops_due != '0);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_owed_q[l] <= '0;
      end else if (drops_due != '0) begin
        drop_owed_q[l] <= DropOwedWidth'(drops_due - 1'b1);
      end
    end
  end

  // Tag fields that only the timing stage and the TEQ act on
  logic unused_tag_fields;
  assign unused_tag_fields = ^teq_buf_beat.tag;

  assign wr_que_open = open_q;
  assign wr_que_busy = sample_valid_s1;

  // Pair selection
  always_comb begin
    pair_any  = 1'b0;
    pair_even = '0;
    pair_ptr  = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (line_pair[l]) begin
        pair_any  = 1'b1;
        pair_even = hold_q[l];
        pair_ptr  = write_ptr_q[l];
      end
    end
  end

  // Commit entry
  assign wr_que_commit_valid = |line_commit;
  assign wr_que_commit_desc = '{
          line: sample_s1.line,
          log2n: sample_s1.log2n,
          epoch: sample_s1.epoch,
          tag: '{ref_sym: 1'b0, gen: sample_s1.gen, seq: sample_s1.seq}
      };

  // RAM write
  assign wr_ram_write_s1 = pair_any;
  assign wr_ram_addr_s1 = BufAddrWidth'({sample_s1.line, pair_ptr});
  assign wr_ram_data_s1 = {sample_s1.value, pair_even};

  // Commit report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ctl_commit_valid_s2 <= 1'b0;
    end else begin
      wr_ctl_commit_valid_s2 <= wr_que_commit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_que_commit_valid) begin
      wr_ctl_commit_line_s2 <= wr_que_commit_desc.line;
      wr_ctl_commit_tag_s2  <= wr_que_commit_desc.tag;
    end
  end

endmodule
