// Correlator sequencer: job state per line, reference reads, queue records
//
// Beats from the timing stage are taken apart into samples, one per cycle.
// For each sample of a line with a job, the line's state decides from the tag
// whether a pass starts, runs, ends or restarts, and the sample leaves as a
// record for the lanes. A reference read is issued for the samples that need
// one, and the record waits for its data before it enters the queue.

module gmb_cor_seq
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned LOG2N_MAX        = 14,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    localparam int unsigned RefWordWidth     = LOG2N_MAX - 1
) (
    input logic clk,
    input logic rst_n,

    input logic         tim_teq_valid,
    input gmb_in_beat_t tim_teq_beat,

    input gmb_cor_cfg_t [NUM_LINES-1:0] ctl_cor_cfg,
    input logic         [NUM_LINES-1:0] ctl_cor_start,
    input logic         [NUM_LINES-1:0] ctl_cor_soft_reset,

    // Reference RAM
    output logic                    cor_ref_rd_valid,
    output logic [   LineWidth-1:0] cor_ref_rd_line,
    output logic [RefWordWidth-1:0] cor_ref_rd_word,
    input  logic [            31:0] ref_cor_rd_data,

    // Write-back state from the memory side
    input logic [NUM_LINES-1:0] mem_seq_busy,
    input logic [NUM_LINES-1:0] mem_seq_job_done,

    // Records toward the queue
    output logic       seq_queue_valid,
    output cor_entry_t seq_queue_entry,

    output logic [NUM_LINES-1:0][CorJobIdWidth-1:0] seq_line_job,
    output logic [NUM_LINES-1:0]                    seq_line_busy,
    output logic [NUM_LINES-1:0]                    seq_line_start,
    output logic [NUM_LINES-1:0]                    seq_line_done
);

  localparam int unsigned RefLatency = 2;
  localparam int unsigned RecordDelay = RefLatency + 1;
  localparam int unsigned CountWidth = (1 << CorPeriodsWidth) + 1;
  localparam int unsigned SpanWidth = 9;
  localparam int unsigned IndexWidth = PosWidth;
  localparam int unsigned SlotWidth = (SAMPLES_PER_BEAT > 1) ? $clog2(SAMPLES_PER_BEAT) : 1;

  typedef struct packed {
    logic [CorLagWidth-1:0] lag_low;
    logic [CorLagWidth-1:0] lag_high;
    logic                   last_of_kind;
    logic [IndexWidth-1:0]  offset;
  } pass_info_t;

  // Lags, delays and offsets of one pass
  function automatic pass_info_t pass_info(
      input cor_kind_e kind, input logic [CorPassWidth-1:0] group,
      input logic [CorTapsWidth-1:0] taps, input logic [CorWindowWidth-1:0] window,
      input logic [CorDelaysWidth-1:0] delays, input logic [CorDelay0Width-1:0] delay0);
    pass_info_t                 info;
    logic       [SpanWidth-1:0] group_end;
    logic       [SpanWidth-1:0] group_start;
    logic       [SpanWidth-1:0] cross_lags;
    logic       [SpanWidth-1:0] rxx_left;

    group_start = (SpanWidth'(group) << 5) + (SpanWidth'(group) << 3);
    group_end = group_start + SpanWidth'(CorLags);
    cross_lags = SpanWidth'(taps) + SpanWidth'(window) + SpanWidth'(delays) - 2;
    rxx_left = SpanWidth'(window) - group_start;

    info = '0;
    unique case (kind)
      COR_KIND_RYY: begin
        info.lag_high     = CorLagWidth'(taps);
        info.last_of_kind = 1'b1;
      end
      COR_KIND_CROSS: begin
        info.lag_low = (group_end > cross_lags) ? CorLagWidth'(group_end - cross_lags) : '0;
        info.lag_high = CorLagWidth'(CorLags);
        info.last_of_kind = (group_end >= cross_lags);
        info.offset = IndexWidth'(delay0) - IndexWidth'(taps) + IndexWidth'(group_end);
      end
      default: begin
        info.lag_high = (rxx_left > SpanWidth'(CorLags)) ? CorLagWidth'(CorLags) :
            CorLagWidth'(rxx_left);
        info.last_of_kind = (group_end >= SpanWidth'(window));
      end
    endcase
    return info;
  endfunction

  // Per-line state
  cor_phase_e      [     NUM_LINES-1:0]                    phase_q;
  cor_kind_e       [     NUM_LINES-1:0]                    kind_q;
  logic            [     NUM_LINES-1:0][ CorPassWidth-1:0] group_q;
  logic            [     NUM_LINES-1:0]                    setup_clean_q;
  logic            [     NUM_LINES-1:0][   CountWidth-1:0] count_q;
  logic            [     NUM_LINES-1:0]                    prev_last_q;
  logic            [     NUM_LINES-1:0][CorJobIdWidth-1:0] job_q;

  // Beat capture and sample select
  logic                                                    beat_valid_q;
  gmb_in_beat_t                                            beat_q;
  logic            [     SlotWidth-1:0]                    slot_q;
  logic                                                    sample_valid;
  gmb_sample_tag_t                                         sample_tag;
  logic            [AfeSampleWidth-1:0]                    sample_value;
  logic            [     LineWidth-1:0]                    sample_line;
  logic                                                    sample_line_ok;
  logic                                                    beat_last_slot;

  // Decision for the sample
  cor_phase_e                                              line_phase;
  cor_kind_e                                               line_kind;
  logic            [  CorPassWidth-1:0]                    line_group;
  logic                                                    line_setup_clean;
  logic            [    CountWidth-1:0]                    line_count;
  logic                                                    line_prev_last;
  gmb_cor_cfg_t                                            line_cfg;
  logic                                                    line_wb_busy;
  logic            [ CorJobIdWidth-1:0]                    line_job;
  logic                                                    line_command;

  pass_info_t                                              info_now;
  pass_info_t                                              info_next;
  cor_kind_e                                               kind_after;
  logic            [  CorPassWidth-1:0]                    group_after;
  logic            [    CountWidth-1:0]                    pass_periods;
  logic                                                    period_start;
  logic                                                    period_clean;
  logic                                                    pass_done;
  logic                                                    pass_start_due;

  cor_phase_e                                              next_phase;
  cor_kind_e                                               next_kind;
  logic            [  CorPassWidth-1:0]                    next_group;
  logic                                                    next_setup_clean;
  logic            [    CountWidth-1:0]                    next_count;
  logic                                                    emit;
  cor_record_t                                             record;
  logic                                                    needs_ref;
  logic            [    IndexWidth-1:0]                    ref_index;

  // Tag fields and pass values that the correlator does not need
  logic                                                    tag_unused;
  logic                                                    info_unused;

  // Records waiting for reference data
  logic                                                    delay_valid_q    [RecordDelay];
  cor_record_t                                             delay_record_q   [RecordDelay];
  logic                                                    delay_high_q     [RecordDelay];
  logic            [AfeSampleWidth-1:0]                    delay_sample_q   [RecordDelay];
  logic            [AfeSampleWidth-1:0]                    ref_sample;

  // Beat capture
  // Beats come at least 8 cycles apart, so the second CPE sample is always
  // taken before the next beat lands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (tim_teq_valid) begin
      beat_valid_q <= 1'b1;
    end else if (beat_last_slot) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tim_teq_valid) begin
      beat_q <= tim_teq_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (tim_teq_valid || beat_last_slot) begin
      slot_q <= '0;
    end else if (beat_valid_q) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign beat_last_slot = beat_valid_q && (32'(slot_q) == SAMPLES_PER_BEAT - 1);
  assign sample_valid = beat_valid_q;
  assign sample_tag = beat_q.tag[slot_q];
  assign sample_value = beat_q.sample[slot_q];
  assign sample_line = sample_tag.line;
  assign sample_line_ok = (32'(sample_line) < NUM_LINES);

  assign tag_unused = ^{sample_tag.keep, sample_tag.first_kept, sample_tag.bank,
                       sample_tag.ev_stuff_refused, sample_tag.ev_bank, sample_tag.seq,
                       sample_tag.gen, sample_tag.epoch, sample_tag.line};

  // State of the sample's line
  always_comb begin
    line_phase       = COR_IDLE;
    line_kind        = COR_KIND_RYY;
    line_group       = '0;
    line_setup_clean = 1'b0;
    line_count       = '0;
    line_prev_last   = 1'b0;
    line_cfg         = '0;
    line_wb_busy     = 1'b0;
    line_job         = '0;
    line_command     = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (sample_line == LineWidth'(line)) begin
        line_phase       = phase_q[line];
        line_kind        = kind_q[line];
        line_group       = group_q[line];
        line_setup_clean = setup_clean_q[line];
        line_count       = count_q[line];
        line_prev_last   = prev_last_q[line];
        line_cfg         = ctl_cor_cfg[line];
        line_wb_busy     = mem_seq_busy[line];
        line_job         = job_q[line];
        line_command     = ctl_cor_start[line] || ctl_cor_soft_reset[line];
      end
    end
  end

  // Pass bookkeeping
  assign info_now = pass_info(
      line_kind, line_group, line_cfg.taps, line_cfg.window, line_cfg.delays, line_cfg.delay0
  );

  always_comb begin
    kind_after  = line_kind;
    group_after = line_group + 1'b1;
    if (info_now.last_of_kind) begin
      kind_after  = (line_kind == COR_KIND_RYY) ? COR_KIND_CROSS : COR_KIND_RXX;
      group_after = '0;
    end
  end

  assign pass_periods = (line_kind == COR_KIND_RXX) ? CountWidth'(1) :
      CountWidth'(1) << line_cfg.periods_log2;

  // A period counts only if it follows a whole period of the line and no
  // slip, stuff, offset or frame change takes effect in it.
  assign period_start = sample_tag.period_start;
  assign period_clean = period_start && line_prev_last && !sample_tag.ev_slip &&
      !sample_tag.ev_stuff && !sample_tag.ev_offset && !sample_tag.ev_frame;

  // The write-back of the previous pass always ends inside the setup period.
  // The wait on it below is a safeguard that the checker shows never acts.
  assign pass_start_due = sample_valid && sample_line_ok && !line_command &&
      (line_phase == COR_SETUP) && period_start && line_setup_clean && period_clean;

  always_comb begin
    next_phase       = line_phase;
    next_kind        = line_kind;
    next_group       = line_group;
    next_setup_clean = line_setup_clean;
    next_count       = line_count;
    pass_done        = 1'b0;
    record           = '0;
    emit             = 1'b0;

    unique case (line_phase)
      COR_SETUP: begin
        if (period_start) begin
          if (pass_start_due && !line_wb_busy) begin
            next_phase   = COR_RUN;
            next_count   = '0;
            record.first = 1'b1;
          end else begin
            next_setup_clean = period_clean;
          end
        end
      end
      COR_RUN: begin
        if (period_start) begin
          next_count = line_count + 1'b1;
          if (next_count == pass_periods) begin
            pass_done        = 1'b1;
            next_setup_clean = period_clean;
            if (info_now.last_of_kind && (line_kind == COR_KIND_RXX)) begin
              next_phase = COR_FINISH;
            end else begin
              next_phase = COR_SETUP;
              next_kind  = kind_after;
              next_group = group_after;
            end
          end else if (!period_clean) begin
            next_phase       = COR_SETUP;
            next_setup_clean = 1'b0;
          end
        end
      end
      default: ;
    endcase

    info_next = pass_info(next_kind, next_group, line_cfg.taps, line_cfg.window, line_cfg.delays,
                          line_cfg.delay0);

    emit                       = sample_valid && sample_line_ok && !line_command &&
        ((next_phase == COR_SETUP) || (next_phase == COR_RUN) || pass_done);
    record.line = sample_line;
    record.job = line_job;
    record.run = (next_phase == COR_RUN);
    record.feed_ref = (next_kind == COR_KIND_RXX);
    record.current_ref = (next_kind == COR_KIND_CROSS);
    record.base_group = (next_kind == COR_KIND_RXX) ? next_group : '0;
    record.lag_low = info_next.lag_low;
    record.lag_high = info_next.lag_high;
    record.shift = line_cfg.shift;
    record.dump = pass_done;
    record.dump_pass.kind = line_kind;
    record.dump_pass.group = line_group;
    record.dump_pass.lag_low = info_now.lag_low;
    record.dump_pass.lag_high = info_now.lag_high;
    record.dump_pass.last = (next_phase == COR_FINISH);
  end

  assign info_unused = ^{info_now.offset, info_next.last_of_kind};

  // Reference index: position in the period minus the pass offset, modulo N
  assign needs_ref = record.feed_ref || (record.current_ref && record.run);
  assign ref_index = (IndexWidth'(sample_tag.pos) - info_next.offset) &
      ((IndexWidth'(1) << sample_tag.log2n) - 1'b1);

  // Line state update
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    logic this_sample;

    assign this_sample = sample_valid && (sample_line == LineWidth'(line));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q[line]       <= COR_IDLE;
        kind_q[line]        <= COR_KIND_RYY;
        group_q[line]       <= '0;
        setup_clean_q[line] <= 1'b0;
        count_q[line]       <= '0;
      end else if (ctl_cor_soft_reset[line]) begin
        phase_q[line] <= COR_IDLE;
      end else if (ctl_cor_start[line]) begin
        phase_q[line]       <= COR_SETUP;
        kind_q[line]        <= COR_KIND_RYY;
        group_q[line]       <= '0;
        setup_clean_q[line] <= 1'b0;
        count_q[line]       <= '0;
      end else if ((phase_q[line] == COR_FINISH) && mem_seq_job_done[line]) begin
        phase_q[line] <= COR_IDLE;
      end else if (this_sample) begin
        phase_q[line]       <= next_phase;
        kind_q[line]        <= next_kind;
        group_q[line]       <= next_group;
        setup_clean_q[line] <= next_setup_clean;
        count_q[line]       <= next_count;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_last_q[line] <= 1'b0;
      end else if (this_sample) begin
        prev_last_q[line] <= sample_tag.last_kept;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[line] <= '0;
      end else if (ctl_cor_start[line] || ctl_cor_soft_reset[line]) begin
        job_q[line] <= job_q[line] + 1'b1;
      end
    end

    assign seq_line_job[line] = job_q[line];
    assign seq_line_busy[line] = (phase_q[line] != COR_IDLE);
    assign seq_line_start[line] = ctl_cor_start[line] && !ctl_cor_soft_reset[line];
    assign seq_line_done[line] = (phase_q[line] == COR_FINISH) && mem_seq_job_done[line] &&
        !ctl_cor_start[line] && !ctl_cor_soft_reset[line];
  end

  // Reference read request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_ref_rd_valid <= 1'b0;
    end else begin
      cor_ref_rd_valid <= emit && needs_ref;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_ref_rd_line <= '0;
      cor_ref_rd_word <= '0;
    end else if (emit && needs_ref) begin
      cor_ref_rd_line <= sample_line;
      cor_ref_rd_word <= RefWordWidth'(ref_index >> 1);
    end
  end

  // Records wait for the reference data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RecordDelay; stage++) begin
        delay_valid_q[stage] <= 1'b0;
      end
    end else begin
      delay_valid_q[0] <= emit;
      for (int stage = 1; stage < RecordDelay; stage++) begin
        delay_valid_q[stage] <= delay_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_record_q[0] <= record;
    delay_high_q[0]   <= ref_index[0];
    delay_sample_q[0] <= sample_value;
    for (int stage = 1; stage < RecordDelay; stage++) begin
      delay_record_q[stage] <= delay_record_q[stage-1];
      delay_high_q[stage]   <= delay_high_q[stage-1];
      delay_sample_q[stage] <= delay_sample_q[stage-1];
    end
  end

  assign ref_sample = delay_high_q[RecordDelay-1] ? ref_cor_rd_data[2*AfeSampleWidth-1:AfeSampleWidth] :
      ref_cor_rd_data[AfeSampleWidth-1:0];

  assign seq_queue_valid = delay_valid_q[RecordDelay-1];
  assign seq_queue_entry.record = delay_record_q[RecordDelay-1];
  assign seq_queue_entry.feed = delay_record_q[RecordDelay-1].feed_ref ? ref_sample :
      delay_sample_q[RecordDelay-1];
  assign seq_queue_entry.current = delay_record_q[RecordDelay-1].current_ref ? ref_sample :
      seq_queue_entry.feed;

endmodule
