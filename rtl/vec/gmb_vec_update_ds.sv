// Downstream report samples of the update unit
//
// Samples wait in a 64-entry queue and are judged one at a time against the
// downstream sync table, one cycle after their table read. A dropped sample
// only pulses its reason. An applied sample reads its pattern byte, forms the
// precoder deltas in two stages and walks its decimated tones, one SUB a row.

module gmb_vec_update_ds
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned FillWidth   = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                         s_err_tvalid,
    output logic                         s_err_tready,
    input  logic [2*VecErrPartWidth-1:0] s_err_tdata,
    input  logic [     VecLineWidth-1:0] s_err_tid,
    input  logic [  VecErrUserWidth-1:0] s_err_tuser,

    input gmb_vec_live_t  ctl_upd_ds_live,
    input gmb_vec_pilot_t ctl_upd_ds_pilot,

    output logic                [VecSeqWidth-1:0] upd_sync_rd_count,
    input  gmb_vec_sync_entry_t                   sync_upd_entry,
    input  gmb_vec_sync_ref_t                     ds_upd_sync_ref,

    output logic                       upd_ds_pat_rd_valid,
    input  logic                       ds_upd_pat_rd_ready,
    output logic [   VecToneWidth-1:0] upd_ds_pat_rd_tone,
    input  logic                       ds_upd_pat_rsp_valid,
    input  logic [VecPatternWidth-1:0] ds_upd_pat_rsp_data,

    output logic              upd_ds_coef_req_valid,
    input  logic              ds_upd_coef_req_ready,
    output gmb_vec_coef_req_t upd_ds_coef_req,

    output gmb_vec_mask_t                 report_applied,
    output gmb_vec_mask_t                 report_drop_age,
    output gmb_vec_mask_t                 report_drop_adapt,
    output gmb_vec_mask_t                 report_drop_incomplete,
    output gmb_vec_mask_t                 report_drop_band,
    output logic          [FillWidth-1:0] report_queue_fill,
    output logic                          report_busy
);

  localparam int unsigned JobDepth = 8;
  localparam int unsigned PatternRequestDepth = 2;
  localparam int unsigned GainWidth = VecErrPartWidth + 2;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned WideWidth = 32;
  localparam int unsigned ToneEndWidth = VecToneWidth + 1;
  localparam int unsigned JobFillWidth = $clog2(JobDepth + 1);

  typedef struct packed {
    logic [VecLineWidth-1:0]           line;
    logic [VecToneWidth-1:0]           tone;
    logic [VecSeqWidth-1:0]            count;
    logic signed [VecErrPartWidth-1:0] err_im;
    logic signed [VecErrPartWidth-1:0] err_re;
  } sample_t;

  typedef struct packed {
    logic [VecLineWidth-1:0]           line;
    logic [VecToneWidth-1:0]           tone;
    logic signed [VecErrPartWidth-1:0] err_im;
    logic signed [VecErrPartWidth-1:0] err_re;
    gmb_vec_mask_t                     pilot;
    gmb_vec_mask_t                     vec_mask;
    logic signed [ShiftWidth-1:0]      shift;
    logic [ToneEndWidth-1:0]           tone_end;
  } job_t;

  typedef logic signed [GainWidth-1:0] gain_t;

  // Queue
  sample_t queue_in;
  sample_t queue_head;
  logic    queue_in_ready;
  logic    queue_head_valid;
  logic    queue_pop;

  assign queue_in.line   = s_err_tid;
  assign queue_in.tone   = s_err_tuser[VecErrToneLow+:VecToneWidth];
  assign queue_in.count  = s_err_tuser[VecErrCountLow+:VecSeqWidth];
  assign queue_in.err_re = s_err_tdata[VecErrPartWidth-1:0];
  assign queue_in.err_im = s_err_tdata[2*VecErrPartWidth-1:VecErrPartWidth];
  assign s_err_tready    = rst_n && queue_in_ready;

  gmb_fifo #(
      .WIDTH($bits(sample_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s_err_tvalid && rst_n),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_head_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .fill     (report_queue_fill)
  );

  // Judge stage
  // The table read address follows the sample held here while it waits. The
  // entry it is judged against is then always the one of its own count.
  sample_t                                judge_sample_q;
  logic                                   judge_valid_q;
  logic                                   judge_advance;
  logic                                   job_room;
  logic                                   job_in_ready;
  logic                                   pattern_req_valid;
  logic                                   pattern_req_ready;
  logic          [      VecToneWidth-1:0] pattern_req_tone;
  logic          [                   1:0] pattern_req_fill;
  logic          [       VecSeqWidth-1:0] judge_age;
  logic                                   judge_hit;
  logic                                   judge_drop_age;
  logic                                   judge_drop_adapt;
  logic                                   judge_drop_incomplete;
  logic                                   judge_drop_band;
  logic                                   judge_applied;
  gmb_vec_mask_t                          judge_line_mask;
  gmb_vec_mask_t                          judge_pilot;
  logic          [VecPilotIndexWidth-1:0] judge_pilot_index;
  logic          [  VecPilotIndexWidth:0] judge_pilot_span;
  job_t                                   judge_job;
  logic          [      ToneEndWidth-1:0] judge_block_end;

  assign job_room = job_in_ready && pattern_req_ready;
  assign judge_advance = judge_valid_q && job_room;
  assign queue_pop = queue_head_valid && (!judge_valid_q || judge_advance);
  // An empty queue reads count 0, to keep the table address known.
  assign upd_sync_rd_count = (judge_valid_q && !judge_advance) ? judge_sample_q.count :
      queue_head_valid ? queue_head.count : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_q <= 1'b0;
    end else if (queue_pop || judge_advance) begin
      judge_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      judge_sample_q <= queue_head;
    end
  end

  // Drop rules, first one that holds
  assign judge_hit = sync_upd_entry.valid && (sync_upd_entry.count == judge_sample_q.count);
  assign judge_age = ds_upd_sync_ref.count - judge_sample_q.count;
  assign judge_drop_age = !judge_hit || (judge_age > VecSeqWidth'(ctl_upd_ds_live.err_age));
  assign judge_drop_adapt = !judge_drop_age && !sync_upd_entry.cfg.adapt_mask[judge_sample_q.line];
  assign judge_drop_incomplete = !judge_drop_age && !judge_drop_adapt && !sync_upd_entry.complete;
  assign judge_drop_band = !judge_drop_age && !judge_drop_adapt && !judge_drop_incomplete &&
      ((judge_sample_q.tone < sync_upd_entry.cfg.band_lo) ||
       (judge_sample_q.tone > sync_upd_entry.cfg.band_hi));
  assign judge_applied = !judge_drop_age && !judge_drop_adapt && !judge_drop_incomplete &&
      !judge_drop_band;
  assign judge_line_mask = gmb_vec_mask_t'(1) << judge_sample_q.line;

  // Pilot bits of the sample's count
  assign judge_pilot_span = (VecPilotIndexWidth + 1)'(1) << ctl_upd_ds_live.pilot_log2;
  assign judge_pilot_index = judge_sample_q.count[VecPilotIndexWidth-1:0] &
      VecPilotIndexWidth'(judge_pilot_span - 1'b1);

  always_comb begin
    for (int unsigned line = 0; line < VecLines; line++) begin
      judge_pilot[line] = ctl_upd_ds_pilot[line][judge_pilot_index];
    end
  end

  // Job of an applied sample
  assign judge_block_end = ToneEndWidth'(judge_sample_q.tone) +
      ((ToneEndWidth'(1) << sync_upd_entry.cfg.decim) - 1'b1);

  always_comb begin
    judge_job.line = judge_sample_q.line;
    judge_job.tone = judge_sample_q.tone;
    judge_job.err_re = judge_sample_q.err_re;
    judge_job.err_im = judge_sample_q.err_im;
    judge_job.pilot = judge_pilot;
    judge_job.vec_mask = sync_upd_entry.cfg.vec_mask;
    judge_job.shift = ShiftWidth'(ctl_upd_ds_live.sync_scale) +
        ShiftWidth'(sync_upd_entry.cfg.step[judge_sample_q.line]) + 1'b1 -
        ShiftWidth'(VecCoefFracBits);
    if (judge_block_end > ToneEndWidth'(sync_upd_entry.cfg.band_hi)) begin
      judge_job.tone_end = ToneEndWidth'(sync_upd_entry.cfg.band_hi);
    end else begin
      judge_job.tone_end = judge_block_end;
    end
  end

  // Outcome pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_applied         <= '0;
      report_drop_age        <= '0;
      report_drop_adapt      <= '0;
      report_drop_incomplete <= '0;
      report_drop_band       <= '0;
    end else begin
      report_applied         <= (judge_advance && judge_applied) ? judge_line_mask : '0;
      report_drop_age        <= (judge_advance && judge_drop_age) ? judge_line_mask : '0;
      report_drop_adapt      <= (judge_advance && judge_drop_adapt) ? judge_line_mask : '0;
      report_drop_incomplete <= (judge_advance && judge_drop_incomplete) ? judge_line_mask : '0;
      report_drop_band       <= (judge_advance && judge_drop_band) ? judge_line_mask : '0;
    end
  end

  // Pattern read and job queue
  logic job_push;
  job_t job_head;
  logic job_head_valid;
  logic job_pop;
  logic [JobFillWidth-1:0] job_fill;
  logic [JobFillWidth-1:0] pattern_fill;
  logic pattern_head_valid;
  logic pattern_in_ready;
  logic [VecPatternWidth-1:0] pattern_head;

  assign job_push = judge_advance && judge_applied;

  // Pattern reads wait in a queue of their own to keep the pattern port's
  // ready out of the path to the sync table's read address.
  gmb_fifo #(
      .WIDTH(VecToneWidth),
      .DEPTH(PatternRequestDepth)
  ) u_pattern_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_push),
      .in_ready (pattern_req_ready),
      .in_data  (judge_sample_q.tone),
      .out_valid(pattern_req_valid),
      .out_ready(ds_upd_pat_rd_ready),
      .out_data (pattern_req_tone),
      .fill     (pattern_req_fill)
  );

  assign upd_ds_pat_rd_valid = pattern_req_valid;
  assign upd_ds_pat_rd_tone  = pattern_req_tone;

  gmb_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (judge_job),
      .out_valid(job_head_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .fill     (job_fill)
  );

  // This FIFO always has room, because every pattern response belongs to a
  // job still queued and the two FIFOs are equally deep.
  gmb_fifo #(
      .WIDTH(VecPatternWidth),
      .DEPTH(JobDepth)
  ) u_patterns (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ds_upd_pat_rsp_valid),
      .in_ready (pattern_in_ready),
      .in_data  (ds_upd_pat_rsp_data),
      .out_valid(pattern_head_valid),
      .out_ready(job_pop),
      .out_data (pattern_head),
      .fill     (pattern_fill)
  );

  // Gain stage
  logic                     gain_valid_q;
  logic                     gain_free;
  logic  [VecLineWidth-1:0] gain_line_q;
  logic  [VecToneWidth-1:0] gain_tone_q;
  logic  [ToneEndWidth-1:0] gain_tone_end_q;
  logic                     gain_left_q;
  logic  [  ShiftWidth-1:0] gain_amount_q;
  logic  [  ShiftWidth-1:0] gain_amount;
  logic  [    VecTerms-1:0] gain_term_en_q;
  gain_t [    VecTerms-1:0] gain_re_q;
  gain_t [    VecTerms-1:0] gain_im_q;
  logic  [    VecTerms-1:0] gain_term_en;
  gain_t [    VecTerms-1:0] gain_re;
  gain_t [    VecTerms-1:0] gain_im;
  logic                     delta_free;

  assign job_pop   = job_head_valid && pattern_head_valid && gain_free;
  assign gain_free = !gain_valid_q || delta_free;

  always_comb begin
    for (int unsigned term = 0; term < VecTerms; term++) begin
      logic  [VecLineWidth-1:0] column;
      logic                     negate_re;
      logic                     negate_im;
      gain_t                    err_re;
      gain_t                    err_im;

      column = term_line(job_head.line, VecTermIndexWidth'(term));
      negate_re = job_head.pilot[column] ^ pattern_head[2*column];
      negate_im = job_head.pilot[column] ^ pattern_head[2*column+1];
      err_re = GainWidth'(job_head.err_re);
      err_im = GainWidth'(job_head.err_im);
      gain_term_en[term] = job_head.vec_mask[column];
      gain_re[term] = (negate_re ? -err_re : err_re) + (negate_im ? -err_im : err_im);
      gain_im[term] = (negate_re ? -err_im : err_im) - (negate_im ? -err_re : err_re);
    end
  end

  assign gain_amount = (job_head.shift <= 0) ? ShiftWidth'(-job_head.shift)
      : ShiftWidth'(job_head.shift - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_valid_q <= 1'b0;
    end else if (gain_free) begin
      gain_valid_q <= job_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      gain_line_q     <= job_head.line;
      gain_tone_q     <= job_head.tone;
      gain_tone_end_q <= job_head.tone_end;
      gain_left_q     <= (job_head.shift <= 0);
      gain_amount_q   <= gain_amount;
      gain_term_en_q  <= gain_term_en;
      gain_re_q       <= gain_re;
      gain_im_q       <= gain_im;
    end
  end

  // Delta stage
  // A right shift by s rounds as ((g >>> (s - 1)) + 1) >>> 1, which equals
  // (g + 2^(s-1)) >>> s and puts the shift ahead of a short increment. The
  // gain stage gives the direction and the amount (-s to the left, s - 1 to
  // the right), so no decode of s is left here.
  function automatic gmb_vec_delta_t report_delta(input gain_t part_re, input gain_t part_im,
                                                  input logic left,
                                                  input logic [ShiftWidth-1:0] amount);
    logic signed [WideWidth-1:0] wide[2];
    logic signed [GainWidth:0] half;
    logic signed [GainWidth:0] rounded;
    gain_t part[2];
    gmb_vec_delta_t delta;

    part[0] = part_re;
    part[1] = part_im;
    for (int unsigned index = 0; index < 2; index++) begin
      half = (GainWidth + 1)'(part[index]) >>> amount;
      rounded = (half + (GainWidth + 1)'(1)) >>> 1;
      if (left) begin
        wide[index] = WideWidth'(part[index]) <<< amount;
      end else begin
        wide[index] = WideWidth'(rounded);
      end
    end
    delta.re = saturate_delta(wide[0]);
    delta.im = saturate_delta(wide[1]);
    return delta;
  endfunction

  function automatic logic signed [VecDeltaWidth-1:0] saturate_delta(
      input logic signed [WideWidth-1:0] value);
    localparam logic signed [WideWidth-1:0] Max = (WideWidth'(1) <<< (VecDeltaWidth - 1)) - 1;
    localparam logic signed [WideWidth-1:0] Min = -(WideWidth'(1) <<< (VecDeltaWidth - 1));
    if (value > Max) begin
      return VecDeltaWidth'(Max);
    end
    if (value < Min) begin
      return VecDeltaWidth'(Min);
    end
    return VecDeltaWidth'(value);
  endfunction

  logic                                         delta_valid_q;
  logic [VecLineWidth-1:0]                      delta_line_q;
  logic [VecToneWidth-1:0]                      delta_tone_q;
  logic [ToneEndWidth-1:0]                      delta_tone_end_q;
  logic [    VecTerms-1:0]                      delta_term_en_q;
  logic [    VecTerms-1:0][VecDeltaWidth*2-1:0] delta_data_q;
  logic [    VecTerms-1:0][VecDeltaWidth*2-1:0] delta_data;
  logic                                         gain_advance;
  logic                                         request_free;

  assign gain_advance = gain_valid_q && delta_free;
  assign delta_free   = !delta_valid_q || request_free;

  always_comb begin
    for (int unsigned term = 0; term < VecTerms; term++) begin
      delta_data[term] = report_delta(gain_re_q[term], gain_im_q[term], gain_left_q, gain_amount_q);
    end
  end

  // A row with no vectored column takes no request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_valid_q <= 1'b0;
    end else if (delta_free) begin
      delta_valid_q <= gain_advance && (gain_term_en_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (gain_advance) begin
      delta_line_q     <= gain_line_q;
      delta_tone_q     <= gain_tone_q;
      delta_tone_end_q <= gain_tone_end_q;
      delta_term_en_q  <= gain_term_en_q;
      delta_data_q     <= delta_data;
    end
  end

  // Request walk over the decimated tones
  logic                    request_valid_q;
  logic [ToneEndWidth-1:0] request_tone_q;
  logic [ToneEndWidth-1:0] request_tone_end_q;
  logic                    request_last;
  logic                    request_take;
  logic                    delta_advance;

  assign request_last  = (request_tone_q == request_tone_end_q);
  assign request_take  = request_valid_q && ds_upd_coef_req_ready;
  assign request_free  = !request_valid_q || (request_take && request_last);
  assign delta_advance = delta_valid_q && request_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_free) begin
      request_valid_q <= delta_advance;
    end
  end

  logic [VecLineWidth-1:0]                      request_line_q;
  logic [    VecTerms-1:0]                      request_term_en_q;
  logic [    VecTerms-1:0][VecDeltaWidth*2-1:0] request_data_q;

  always_ff @(posedge clk) begin
    if (delta_advance) begin
      request_tone_q     <= ToneEndWidth'(delta_tone_q);
      request_tone_end_q <= delta_tone_end_q;
      request_line_q     <= delta_line_q;
      request_term_en_q  <= delta_term_en_q;
      request_data_q     <= delta_data_q;
    end else if (request_take) begin
      request_tone_q <= request_tone_q + 1'b1;
    end
  end

  assign upd_ds_coef_req_valid = request_valid_q;
  assign upd_ds_coef_req.op = COEF_OP_SUB;
  assign upd_ds_coef_req.row = {request_tone_q[VecToneWidth-1:0], request_line_q};
  assign upd_ds_coef_req.term_en = request_term_en_q;
  assign upd_ds_coef_req.data = request_data_q;

  assign report_busy = queue_head_valid || judge_valid_q || pattern_req_valid ||
      job_head_valid || gain_valid_q || delta_valid_q || request_valid_q;

  logic unused_report_fields;
  assign unused_report_fields = ^{
    job_fill, pattern_fill, pattern_in_ready, pattern_req_fill, ctl_upd_ds_live, ds_upd_sync_ref.index,
    ds_upd_sync_ref.phase
  };

endmodule
