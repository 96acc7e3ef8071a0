// Upstream update walk over the sync errors of a complete sync set
//
// The matrix writes the errors into the sync error RAM. A finished complete
// set starts a walk over its decimated tones: a fetch front reads each tone's
// errors, direct-path rows and pattern byte ahead of use, a loader gathers
// them into a staging record, and the work record feeds the arithmetic one
// line pair a cycle. Finished rows queue for the canceller and direct-path
// request registers, which walk the decimated tones of each row.

module gmb_vec_update_us
  import gmb_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gmb_vec_live_t  ctl_upd_us_live,
    input gmb_vec_pilot_t ctl_upd_us_pilot,

    output logic                       upd_us_pat_rd_valid,
    input  logic                       us_upd_pat_rd_ready,
    output logic [   VecToneWidth-1:0] upd_us_pat_rd_tone,
    input  logic                       us_upd_pat_rsp_valid,
    input  logic [VecPatternWidth-1:0] us_upd_pat_rsp_data,

    input  logic                                     mat_upd_err_valid,
    input  logic               [VecRowAddrWidth-1:0] mat_upd_err_row,
    input  logic               [VecSyncErrWidth-1:0] mat_upd_err_data,
    input  logic                                     mat_upd_done_valid,
    input  gmb_vec_sync_done_t                       mat_upd_done,
    output logic                                     upd_mat_busy,

    output logic              upd_us_coef_req_valid,
    input  logic              us_upd_coef_req_ready,
    output gmb_vec_coef_req_t upd_us_coef_req,

    output logic              upd_diag_req_valid,
    input  logic              diag_upd_req_ready,
    output gmb_vec_diag_req_t upd_diag_req,
    input  logic              diag_upd_rsp_valid,
    input  gmb_vec_diag_row_t diag_upd_rsp_row,

    output logic walk_sync_skip,
    output logic walk_sync_done
);

  localparam int unsigned ErrDepth = 8;
  localparam int unsigned RecipDepth = 8;
  localparam int unsigned PatternDepth = 2;
  localparam int unsigned RowDepth = 8;
  localparam int unsigned TagDepth = 16;
  localparam int unsigned ToneEndWidth = VecToneWidth + 1;
  localparam int unsigned CreditWidth = 4;
  localparam int unsigned TagCountWidth = 5;
  localparam int unsigned SlotWidth = 2;
  localparam logic [SlotWidth-1:0] DiagSlot = SlotWidth'(VecTerms);
  localparam int unsigned RowFillWidth = $clog2(RowDepth + 1);

  typedef struct packed {
    logic                                r_valid;
    logic [VecRecipExpWidth-1:0]         r_exp;
    logic signed [VecRecipPartWidth-1:0] r_re;
    logic signed [VecRecipPartWidth-1:0] r_im;
  } recip_t;

  typedef struct packed {
    logic [VecLineWidth-1:0] line;
    logic [SlotWidth-1:0]    slot;
    logic [VecToneWidth-1:0] tone;
    logic                    term_on;
    logic                    row_adapts;
  } step_tag_t;

  typedef struct packed {
    logic [VecLineWidth-1:0]                  line;
    logic [VecToneWidth-1:0]                  tone;
    logic [VecTerms-1:0]                      term_en;
    logic [VecTerms-1:0][VecDeltaWidth*2-1:0] data;
  } cancel_row_t;

  typedef struct packed {
    logic [VecLineWidth-1:0]             line;
    logic [VecToneWidth-1:0]             tone;
    logic signed [VecDiagDeltaWidth-1:0] re;
    logic signed [VecDiagDeltaWidth-1:0] im;
  } diag_add_t;

  function automatic logic [VecLineWidth-1:0] lowest_line(input gmb_vec_mask_t mask);
    for (int unsigned line = 0; line < VecLines; line++) begin
      if (mask[line]) begin
        return VecLineWidth'(line);
      end
    end
    return '0;
  endfunction

  function automatic logic [ToneEndWidth-1:0] block_end(input logic [VecToneWidth-1:0] tone,
                                                        input logic [VecDecimWidth-1:0] decim,
                                                        input logic [VecToneWidth-1:0] band_hi);
    logic [ToneEndWidth-1:0] last;
    last = ToneEndWidth'(tone) + ((ToneEndWidth'(1) << decim) - 1'b1);
    return (last > ToneEndWidth'(band_hi)) ? ToneEndWidth'(band_hi) : last;
  endfunction

  // Walk start and end
  logic                                   walk_busy_q;
  logic                                   walk_prep_q;
  logic                                   walk_start;
  logic                                   walk_finish;
  logic          [       VecSeqWidth-1:0] walk_count_q;
  gmb_vec_cfg_t                           walk_cfg_q;
  gmb_vec_mask_t                          walk_pilot_q;
  gmb_vec_mask_t                          walk_adapt;
  logic          [      ToneEndWidth-1:0] walk_top_q;
  logic          [      ToneEndWidth-1:0] walk_top;
  logic          [      ToneEndWidth-1:0] walk_stride;
  logic          [                   2:0] walk_lines;
  logic          [VecPilotIndexWidth-1:0] walk_pilot_index;
  logic          [  VecPilotIndexWidth:0] walk_pilot_span;
  logic          [      ToneEndWidth-1:0] walk_half;

  assign walk_start = mat_upd_done_valid && !mat_upd_done.skipped && mat_upd_done.complete &&
      !walk_busy_q;
  assign walk_adapt = walk_cfg_q.adapt_mask & walk_cfg_q.vec_mask;
  assign walk_stride = ToneEndWidth'(1) << walk_cfg_q.decim;
  assign walk_lines = 3'($countones(walk_cfg_q.vec_mask));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_prep_q <= 1'b0;
    end else begin
      walk_prep_q <= walk_start;
      if (walk_start) begin
        walk_busy_q <= 1'b1;
      end else if (walk_finish) begin
        walk_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_count_q <= mat_upd_done.count;
      walk_cfg_q   <= mat_upd_done.cfg;
    end
  end

  // A sync set that finishes while a walk runs makes no update, and it is
  // counted as skipped like one the matrix skipped itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sync_skip <= 1'b0;
      walk_sync_done <= 1'b0;
    end else begin
      walk_sync_skip <= mat_upd_done_valid &&
          (mat_upd_done.skipped || (mat_upd_done.complete && walk_busy_q));
      walk_sync_done <= walk_finish;
    end
  end

  // Busy also covers a sync set from its first error write to its end. The
  // members of two sets can leave interleaved, and a later sync set whose
  // first member left in that window would otherwise write its errors over
  // the ones that the walk has still to read. Its own done, or the done of an
  // incomplete set, ends the window, and a skipped set's done does not.
  logic errors_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_pending_q <= 1'b0;
    end else if (mat_upd_done_valid && !mat_upd_done.skipped) begin
      errors_pending_q <= 1'b0;
    end else if (mat_upd_err_valid && !walk_busy_q) begin
      errors_pending_q <= 1'b1;
    end
  end

  assign upd_mat_busy = walk_busy_q || errors_pending_q;

  // Pilot bits and last base tone, taken in the cycle after the start
  // Base tones stop at N/2 - 1, because the matrix forms no error above.
  assign walk_pilot_span = (VecPilotIndexWidth + 1)'(1) << ctl_upd_us_live.pilot_log2;
  assign walk_pilot_index = walk_count_q[VecPilotIndexWidth-1:0] &
      VecPilotIndexWidth'(walk_pilot_span - 1'b1);
  assign walk_half = ToneEndWidth'(1) << (walk_cfg_q.log2n - 1'b1);
  assign walk_top = (walk_half - 1'b1 < ToneEndWidth'(walk_cfg_q.band_hi)) ? walk_half - 1'b1 :
      ToneEndWidth'(walk_cfg_q.band_hi);

  always_ff @(posedge clk) begin
    if (walk_prep_q) begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        walk_pilot_q[line] <= ctl_upd_us_pilot[line][walk_pilot_index];
      end
      walk_top_q <= walk_top;
    end
  end

  // Sync error RAM
  // Matrix writes win the port. They come at most every other cycle, and the
  // fetch reads in between.
  logic                                   fetch_active_q;
  logic          [      ToneEndWidth-1:0] fetch_tone_q;
  gmb_vec_mask_t                          fetch_err_left_q;
  gmb_vec_mask_t                          fetch_recip_left_q;
  logic                                   fetch_pattern_left_q;
  logic                                   fetch_err_issue;
  logic          [      VecLineWidth-1:0] fetch_err_line;
  logic                                   err_read_q;
  logic          [   VecSyncErrWidth-1:0] err_ram_rdata;
  logic          [       CreditWidth-1:0] err_credit_q;
  logic                                   err_head_valid;
  logic          [   VecSyncErrWidth-1:0] err_head;
  logic                                   err_in_ready;
  logic                                   load_step;
  logic          [$clog2(ErrDepth+1)-1:0] err_fill;

  assign fetch_err_line = lowest_line(fetch_err_left_q);
  assign fetch_err_issue = fetch_active_q && (fetch_err_left_q != '0) &&
      (err_credit_q < CreditWidth'(ErrDepth)) && !mat_upd_err_valid;

  gmb_ram_sp #(
      .DEPTH(VecRows),
      .WIDTH(VecSyncErrWidth)
  ) u_err_ram (
      .clk(clk),
      .ram_en(mat_upd_err_valid || fetch_err_issue),
      .ram_we(mat_upd_err_valid),
      .ram_addr (mat_upd_err_valid ? mat_upd_err_row :
                                     {fetch_tone_q[VecToneWidth-1:0], fetch_err_line}),
      .ram_wdata(mat_upd_err_data),
      .ram_rdata(err_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_read_q <= 1'b0;
    end else begin
      err_read_q <= fetch_err_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_credit_q <= '0;
    end else begin
      err_credit_q <= err_credit_q + CreditWidth'(fetch_err_issue) - CreditWidth'(load_step);
    end
  end

  gmb_fifo #(
      .WIDTH(VecSyncErrWidth),
      .DEPTH(ErrDepth)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (err_read_q),
      .in_ready (err_in_ready),
      .in_data  (err_ram_rdata),
      .out_valid(err_head_valid),
      .out_ready(load_step),
      .out_data (err_head),
      .fill     (err_fill)
  );

  // Direct-path port: fetch READs first, then the ADDs
  logic                                         diag_out_valid_q;
  gmb_vec_diag_req_t                            diag_out_q;
  logic                                         diag_out_read_q;
  logic                                         diag_load_free;
  logic                                         diag_take;
  logic                                         fetch_recip_issue;
  logic              [        VecLineWidth-1:0] fetch_recip_line;
  logic                                         add_valid_q;
  logic                                         add_load;
  logic              [       TagCountWidth-1:0] diag_outstanding_q;
  logic                                         diag_room;
  logic              [         CreditWidth-1:0] recip_credit_q;
  logic                                         recip_head_valid;
  recip_t                                       recip_head;
  recip_t                                       recip_in;
  logic                                         recip_in_ready;
  logic                                         tag_head_valid;
  logic                                         tag_head_read;
  logic                                         tag_in_ready;
  logic              [  $clog2(TagDepth+1)-1:0] tag_fill;
  logic              [$clog2(RecipDepth+1)-1:0] recip_fill;
  logic              [        VecLineWidth-1:0] add_line_q;
  logic              [        ToneEndWidth-1:0] add_tone_q;
  logic signed       [   VecDiagDeltaWidth-1:0] add_re_q;
  logic signed       [   VecDiagDeltaWidth-1:0] add_im_q;

  assign diag_load_free = !diag_out_valid_q || diag_upd_req_ready;
  assign diag_take = diag_out_valid_q && diag_upd_req_ready;
  assign diag_room = diag_outstanding_q < TagCountWidth'(TagDepth);
  assign fetch_recip_line = lowest_line(fetch_recip_left_q);
  assign fetch_recip_issue = fetch_active_q && (fetch_recip_left_q != '0) &&
      (recip_credit_q < CreditWidth'(RecipDepth)) && diag_load_free && diag_room;
  assign add_load = !fetch_recip_issue && add_valid_q && diag_load_free && diag_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_out_valid_q <= 1'b0;
    end else if (diag_load_free) begin
      diag_out_valid_q <= fetch_recip_issue || add_load;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_recip_issue) begin
      diag_out_read_q <= 1'b1;
      diag_out_q.op   <= DIAG_OP_READ;
      diag_out_q.row  <= {fetch_tone_q[VecToneWidth-1:0], fetch_recip_line};
      diag_out_q.re   <= '0;
      diag_out_q.im   <= '0;
    end else if (add_load) begin
      diag_out_read_q <= 1'b0;
      diag_out_q.op   <= DIAG_OP_ADD;
      diag_out_q.row  <= {add_tone_q[VecToneWidth-1:0], add_line_q};
      diag_out_q.re   <= add_re_q;
      diag_out_q.im   <= add_im_q;
    end
  end

  assign upd_diag_req_valid = diag_out_valid_q;
  assign upd_diag_req = diag_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_outstanding_q <= '0;
    end else begin
      diag_outstanding_q <= diag_outstanding_q + TagCountWidth'(fetch_recip_issue || add_load) -
          TagCountWidth'(diag_upd_rsp_valid);
    end
  end

  // Every response of the port pops one tag, and only READ responses are kept.
  gmb_fifo #(
      .WIDTH(1),
      .DEPTH(TagDepth)
  ) u_diag_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (diag_take),
      .in_ready (tag_in_ready),
      .in_data  (diag_out_read_q),
      .out_valid(tag_head_valid),
      .out_ready(diag_upd_rsp_valid),
      .out_data (tag_head_read),
      .fill     (tag_fill)
  );

  assign recip_in.r_valid = diag_upd_rsp_row.r_valid;
  assign recip_in.r_exp   = diag_upd_rsp_row.r_exp;
  assign recip_in.r_re    = diag_upd_rsp_row.r_re;
  assign recip_in.r_im    = diag_upd_rsp_row.r_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_credit_q <= '0;
    end else begin
      recip_credit_q <= recip_credit_q + CreditWidth'(fetch_recip_issue) - CreditWidth'(load_step);
    end
  end

  gmb_fifo #(
      .WIDTH($bits(recip_t)),
      .DEPTH(RecipDepth)
  ) u_recip_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (diag_upd_rsp_valid && tag_head_read),
      .in_ready (recip_in_ready),
      .in_data  (recip_in),
      .out_valid(recip_head_valid),
      .out_ready(load_step),
      .out_data (recip_head),
      .fill     (recip_fill)
  );

  // Pattern reads
  logic                              pattern_req_valid_q;
  logic [          VecToneWidth-1:0] pattern_req_tone_q;
  logic                              fetch_pattern_issue;
  logic [           CreditWidth-1:0] pattern_credit_q;
  logic                              pattern_head_valid;
  logic [       VecPatternWidth-1:0] pattern_head;
  logic                              pattern_in_ready;
  logic                              load_last;
  logic                              load_pattern;
  logic [$clog2(PatternDepth+1)-1:0] pattern_fill;

  assign fetch_pattern_issue = fetch_active_q && fetch_pattern_left_q &&
      (pattern_credit_q < CreditWidth'(PatternDepth)) &&
      (!pattern_req_valid_q || us_upd_pat_rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_req_valid_q <= 1'b0;
    end else if (fetch_pattern_issue) begin
      pattern_req_valid_q <= 1'b1;
    end else if (us_upd_pat_rd_ready) begin
      pattern_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pattern_issue) begin
      pattern_req_tone_q <= fetch_tone_q[VecToneWidth-1:0];
    end
  end

  assign upd_us_pat_rd_valid = pattern_req_valid_q;
  assign upd_us_pat_rd_tone  = pattern_req_tone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_credit_q <= '0;
    end else begin
      pattern_credit_q <= pattern_credit_q + CreditWidth'(fetch_pattern_issue) -
          CreditWidth'(load_pattern);
    end
  end

  gmb_fifo #(
      .WIDTH(VecPatternWidth),
      .DEPTH(PatternDepth)
  ) u_pattern_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (us_upd_pat_rsp_valid),
      .in_ready (pattern_in_ready),
      .in_data  (us_upd_pat_rsp_data),
      .out_valid(pattern_head_valid),
      .out_ready(load_pattern),
      .out_data (pattern_head),
      .fill     (pattern_fill)
  );

  // Fetch front
  gmb_vec_mask_t                    fetch_err_left_next;
  gmb_vec_mask_t                    fetch_recip_left_next;
  logic                             fetch_pattern_left_next;
  logic                             fetch_tone_done;
  logic          [ToneEndWidth-1:0] fetch_tone_next;

  assign fetch_err_left_next = fetch_err_left_q &
      ~(fetch_err_issue ? gmb_vec_mask_t'(1) << fetch_err_line : '0);
  assign fetch_recip_left_next = fetch_recip_left_q &
      ~(fetch_recip_issue ? gmb_vec_mask_t'(1) << fetch_recip_line : '0);
  assign fetch_pattern_left_next = fetch_pattern_left_q && !fetch_pattern_issue;
  assign fetch_tone_done = fetch_active_q && (fetch_err_left_next == '0) &&
      (fetch_recip_left_next == '0) && !fetch_pattern_left_next;
  assign fetch_tone_next = fetch_tone_q + walk_stride;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q       <= 1'b0;
      fetch_tone_q         <= '0;
      fetch_err_left_q     <= '0;
      fetch_recip_left_q   <= '0;
      fetch_pattern_left_q <= 1'b0;
    end else if (walk_prep_q) begin
      fetch_active_q       <= (ToneEndWidth'(walk_cfg_q.band_lo) <= walk_top) &&
          (walk_cfg_q.vec_mask != '0);
      fetch_tone_q <= ToneEndWidth'(walk_cfg_q.band_lo);
      fetch_err_left_q <= walk_cfg_q.vec_mask;
      fetch_recip_left_q <= walk_cfg_q.vec_mask;
      fetch_pattern_left_q <= 1'b1;
    end else if (fetch_tone_done) begin
      fetch_active_q       <= (fetch_tone_next <= walk_top_q);
      fetch_tone_q         <= fetch_tone_next;
      fetch_err_left_q     <= walk_cfg_q.vec_mask;
      fetch_recip_left_q   <= walk_cfg_q.vec_mask;
      fetch_pattern_left_q <= 1'b1;
    end else begin
      fetch_err_left_q     <= fetch_err_left_next;
      fetch_recip_left_q   <= fetch_recip_left_next;
      fetch_pattern_left_q <= fetch_pattern_left_next;
    end
  end

  // Loader into the staging record, one line a cycle
  gmb_vec_mask_t                                            load_left_q;
  logic          [   ToneEndWidth-1:0]                      load_tone_q;
  logic          [   VecLineWidth-1:0]                      load_line;
  logic                                                     stage_full_q;
  logic          [   VecToneWidth-1:0]                      stage_tone_q;
  logic          [VecPatternWidth-1:0]                      stage_pattern_q;
  logic          [       VecLines-1:0][VecSyncErrWidth-1:0] stage_err_q;
  recip_t        [       VecLines-1:0]                      stage_recip_q;
  logic                                                     work_take;

  assign load_line = lowest_line(load_left_q);
  assign load_last = (load_left_q & ~(gmb_vec_mask_t'(1) << load_line)) == '0;
  assign load_step = (load_left_q != '0) && !stage_full_q && err_head_valid &&
      recip_head_valid && (!load_last || pattern_head_valid);
  assign load_pattern = load_step && load_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_left_q  <= '0;
      load_tone_q  <= '0;
      stage_full_q <= 1'b0;
    end else begin
      if (walk_prep_q) begin
        load_left_q <= walk_cfg_q.vec_mask;
        load_tone_q <= ToneEndWidth'(walk_cfg_q.band_lo);
      end else if (load_pattern) begin
        load_left_q <= walk_cfg_q.vec_mask;
        load_tone_q <= load_tone_q + walk_stride;
      end else if (load_step) begin
        load_left_q <= load_left_q & ~(gmb_vec_mask_t'(1) << load_line);
      end

      if (load_pattern) begin
        stage_full_q <= 1'b1;
      end else if (work_take) begin
        stage_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_step) begin
      stage_err_q[load_line]   <= err_head;
      stage_recip_q[load_line] <= recip_head;
    end
    if (load_pattern) begin
      stage_pattern_q <= pattern_head;
      stage_tone_q    <= load_tone_q[VecToneWidth-1:0];
    end
  end

  // Work record, one line pair a cycle: three terms of row i, then its diagonal
  logic                                                     work_valid_q;
  gmb_vec_mask_t                                            work_left_q;
  logic          [      SlotWidth-1:0]                      work_slot_q;
  logic          [   VecToneWidth-1:0]                      work_tone_q;
  logic          [VecPatternWidth-1:0]                      work_pattern_q;
  logic          [       VecLines-1:0][VecSyncErrWidth-1:0] work_err_q;
  recip_t        [       VecLines-1:0]                      work_recip_q;
  logic          [   VecLineWidth-1:0]                      work_line;
  logic          [   VecLineWidth-1:0]                      work_column;
  logic                                                     work_row_last;
  gmb_vec_mask_t                                            work_left_next;
  logic                                                     work_last;
  logic          [    CreditWidth-1:0]                      cancel_reserved_q;
  logic          [    CreditWidth-1:0]                      add_reserved_q;
  logic                                                     cancel_pop;
  logic                                                     add_pop;
  logic                                                     rows_room;

  assign work_line = lowest_line(work_left_q);
  assign work_column = (work_slot_q == DiagSlot) ? work_line : term_line(work_line, work_slot_q);
  assign work_row_last = (work_slot_q == DiagSlot);
  assign work_last = work_valid_q && work_row_last &&
      ((work_left_q & ~(gmb_vec_mask_t'(1) << work_line)) == '0);

  // A tone starts only when both row FIFOs have room for one row per
  // vectored line.
  assign rows_room = (cancel_reserved_q + CreditWidth'(walk_lines) <= CreditWidth'(RowDepth)) &&
      (add_reserved_q + CreditWidth'(walk_lines) <= CreditWidth'(RowDepth));
  assign work_take = stage_full_q && (!work_valid_q || work_last) && rows_room;
  assign work_left_next = work_left_q & ~(gmb_vec_mask_t'(1) << work_line);

  // A row that does not adapt needs only its diagonal step.
  function automatic logic [SlotWidth-1:0] row_first_slot(input gmb_vec_mask_t rows_left);
    return walk_adapt[lowest_line(rows_left)] ? '0 : DiagSlot;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q <= 1'b0;
      work_left_q  <= '0;
      work_slot_q  <= '0;
    end else if (work_take) begin
      work_valid_q <= 1'b1;
      work_left_q  <= walk_cfg_q.vec_mask;
      work_slot_q  <= row_first_slot(walk_cfg_q.vec_mask);
    end else if (work_valid_q) begin
      work_valid_q <= !work_last;
      work_slot_q  <= work_row_last ? row_first_slot(work_left_next) : work_slot_q + 1'b1;
      if (work_row_last) begin
        work_left_q <= work_left_q & ~(gmb_vec_mask_t'(1) << work_line);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (work_take) begin
      work_tone_q    <= stage_tone_q;
      work_pattern_q <= stage_pattern_q;
      work_err_q     <= stage_err_q;
      work_recip_q   <= stage_recip_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_reserved_q <= '0;
      add_reserved_q    <= '0;
    end else begin
      cancel_reserved_q <= cancel_reserved_q + (work_take ? CreditWidth'(walk_lines) : '0) -
          CreditWidth'(cancel_pop);
      add_reserved_q <= add_reserved_q + (work_take ? CreditWidth'(walk_lines) : '0) -
          CreditWidth'(add_pop);
    end
  end

  // Step into the arithmetic
  step_tag_t                              step_tag;
  recip_t                                 step_recip;
  logic           [   VecRecipExpWidth:0] step_shift;
  logic signed    [VecDiagDeltaWidth-1:0] result_diag_re;
  logic signed    [VecDiagDeltaWidth-1:0] result_diag_im;
  logic                                   result_valid;
  logic           [$bits(step_tag_t)-1:0] result_tag_bits;
  step_tag_t                              result_tag;
  gmb_vec_delta_t                         result_delta;
  logic                                   arith_busy;
  logic                                   work_negate_re;
  logic                                   work_negate_im;

  assign step_recip = work_recip_q[work_column];
  assign work_negate_re = walk_pilot_q[work_column] ^ work_pattern_q[2*work_column];
  assign work_negate_im = walk_pilot_q[work_column] ^ work_pattern_q[2*work_column+1];
  assign step_shift = (VecRecipExpWidth + 1)'(step_recip.r_exp) +
      (VecRecipExpWidth + 1)'(walk_cfg_q.step[work_line]) - (VecRecipExpWidth + 1)'(13);
  assign step_tag.line = work_line;
  assign step_tag.slot = work_slot_q;
  assign step_tag.tone = work_tone_q;
  assign step_tag.row_adapts = walk_adapt[work_line];
  assign step_tag.term_on = !work_row_last && walk_adapt[work_line] &&
      walk_cfg_q.vec_mask[work_column] && step_recip.r_valid;

  // Operand register, so the line select and the first add sit in two stages
  logic                                step_valid_q;
  step_tag_t                           step_tag_q;
  logic signed [   VecUsPartWidth-1:0] step_err_re_q;
  logic signed [   VecUsPartWidth-1:0] step_err_im_q;
  logic                                step_negate_re_q;
  logic                                step_negate_im_q;
  logic signed [VecRecipPartWidth-1:0] step_recip_re_q;
  logic signed [VecRecipPartWidth-1:0] step_recip_im_q;
  logic        [ VecRecipExpWidth-1:0] step_shift_q;
  logic        [     VecStepWidth-1:0] step_dstep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= work_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (work_valid_q) begin
      step_tag_q       <= step_tag;
      step_err_re_q    <= work_err_q[work_line][VecUsPartWidth-1:0];
      step_err_im_q    <= work_err_q[work_line][VecSyncErrWidth-1:VecUsPartWidth];
      step_negate_re_q <= work_negate_re;
      step_negate_im_q <= work_negate_im;
      step_recip_re_q  <= step_recip.r_re;
      step_recip_im_q  <= step_recip.r_im;
      step_shift_q     <= step_shift[VecRecipExpWidth-1:0];
      step_dstep_q     <= walk_cfg_q.dstep[work_line];
    end
  end

  gmb_vec_update_us_arith #(
      .TAG_WIDTH($bits(step_tag_t))
  ) u_arith (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_valid    (step_valid_q),
      .step_tag      (step_tag_q),
      .step_err_re   (step_err_re_q),
      .step_err_im   (step_err_im_q),
      .step_negate_re(step_negate_re_q),
      .step_negate_im(step_negate_im_q),
      .step_recip_re (step_recip_re_q),
      .step_recip_im (step_recip_im_q),
      .step_shift    (step_shift_q),
      .step_dstep    (step_dstep_q),
      .result_valid  (result_valid),
      .result_tag    (result_tag_bits),
      .result_delta  (result_delta),
      .result_diag_re(result_diag_re),
      .result_diag_im(result_diag_im),
      .arith_busy    (arith_busy)
  );

  assign result_tag = step_tag_t'(result_tag_bits);

  // Row assembly
  logic        [VecTerms-1:0]                      row_term_en_q;
  logic        [VecTerms-1:0][VecDeltaWidth*2-1:0] row_data_q;
  logic                                            row_push;
  cancel_row_t                                     cancel_in;
  diag_add_t                                       add_in;

  assign row_push = result_valid && (result_tag.slot == DiagSlot);

  always_ff @(posedge clk) begin
    if (result_valid && (result_tag.slot != DiagSlot)) begin
      row_term_en_q[result_tag.slot] <= result_tag.term_on;
      row_data_q[result_tag.slot]    <= result_delta;
    end
  end

  assign cancel_in.line    = result_tag.line;
  assign cancel_in.tone    = result_tag.tone;
  assign cancel_in.term_en = result_tag.row_adapts ? row_term_en_q : '0;
  assign cancel_in.data    = row_data_q;
  assign add_in.line       = result_tag.line;
  assign add_in.tone       = result_tag.tone;
  assign add_in.re         = result_diag_re;
  assign add_in.im         = result_diag_im;

  // Canceller requests
  cancel_row_t                                         cancel_head;
  logic                                                cancel_head_valid;
  logic                                                cancel_in_ready;
  logic                                                cancel_valid_q;
  logic        [ToneEndWidth-1:0]                      cancel_tone_q;
  logic        [ToneEndWidth-1:0]                      cancel_end_q;
  logic        [VecLineWidth-1:0]                      cancel_line_q;
  logic        [    VecTerms-1:0]                      cancel_term_en_q;
  logic        [    VecTerms-1:0][VecDeltaWidth*2-1:0] cancel_data_q;
  logic                                                cancel_take;
  logic                                                cancel_free;
  logic        [RowFillWidth-1:0]                      cancel_fill;
  logic        [RowFillWidth-1:0]                      add_fill;

  gmb_fifo #(
      .WIDTH($bits(cancel_row_t)),
      .DEPTH(RowDepth)
  ) u_cancel_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (row_push),
      .in_ready (cancel_in_ready),
      .in_data  (cancel_in),
      .out_valid(cancel_head_valid),
      .out_ready(cancel_pop),
      .out_data (cancel_head),
      .fill     (cancel_fill)
  );

  assign cancel_take = cancel_valid_q && us_upd_coef_req_ready;
  assign cancel_free = !cancel_valid_q || (cancel_take && (cancel_tone_q == cancel_end_q));
  assign cancel_pop  = cancel_head_valid && cancel_free;

  // A row with no term to change takes no request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
    end else if (cancel_free) begin
      cancel_valid_q <= cancel_pop && (cancel_head.term_en != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_pop) begin
      cancel_tone_q    <= ToneEndWidth'(cancel_head.tone);
      cancel_end_q     <= block_end(cancel_head.tone, walk_cfg_q.decim, walk_cfg_q.band_hi);
      cancel_line_q    <= cancel_head.line;
      cancel_term_en_q <= cancel_head.term_en;
      cancel_data_q    <= cancel_head.data;
    end else if (cancel_take) begin
      cancel_tone_q <= cancel_tone_q + 1'b1;
    end
  end

  assign upd_us_coef_req_valid   = cancel_valid_q;
  assign upd_us_coef_req.op      = COEF_OP_SUB;
  assign upd_us_coef_req.row     = {cancel_tone_q[VecToneWidth-1:0], cancel_line_q};
  assign upd_us_coef_req.term_en = cancel_term_en_q;
  assign upd_us_coef_req.data    = cancel_data_q;

  // Direct-path ADDs
  diag_add_t                    add_head;
  logic                         add_head_valid;
  logic                         add_in_ready;
  logic      [ToneEndWidth-1:0] add_end_q;
  logic                         add_free;

  gmb_fifo #(
      .WIDTH($bits(diag_add_t)),
      .DEPTH(RowDepth)
  ) u_add_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (row_push),
      .in_ready (add_in_ready),
      .in_data  (add_in),
      .out_valid(add_head_valid),
      .out_ready(add_pop),
      .out_data (add_head),
      .fill     (add_fill)
  );

  assign add_free = !add_valid_q || (add_load && (add_tone_q == add_end_q));
  assign add_pop  = add_head_valid && add_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
    end else if (add_free) begin
      add_valid_q <= add_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (add_pop) begin
      add_tone_q <= ToneEndWidth'(add_head.tone);
      add_end_q  <= block_end(add_head.tone, walk_cfg_q.decim, walk_cfg_q.band_hi);
      add_line_q <= add_head.line;
      add_re_q   <= add_head.re;
      add_im_q   <= add_head.im;
    end else if (add_load) begin
      add_tone_q <= add_tone_q + 1'b1;
    end
  end

  // Walk end: every tone fetched, used and its requests taken
  assign walk_finish = walk_busy_q && !walk_prep_q && !fetch_active_q &&
      (err_credit_q == '0) && (recip_credit_q == '0) && (pattern_credit_q == '0) &&
      !stage_full_q && !work_valid_q && !step_valid_q && !arith_busy && !cancel_head_valid && !cancel_valid_q &&
      !add_head_valid && !add_valid_q && !diag_out_valid_q && !pattern_req_valid_q;

  logic unused_walk_fields;
  assign unused_walk_fields = ^{
    err_in_ready, recip_in_ready, tag_head_valid, tag_in_ready, pattern_in_ready,
    cancel_in_ready, add_in_ready, step_shift, load_tone_q[VecToneWidth], walk_count_q,
    err_fill, tag_fill, recip_fill, pattern_fill, cancel_fill, add_fill,
    ctl_upd_us_live, diag_upd_rsp_row.d_re, diag_upd_rsp_row.d_im
  };

endmodule
