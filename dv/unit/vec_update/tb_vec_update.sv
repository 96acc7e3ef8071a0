// Unit testbench of the vectoring update unit

module tb_vec_update;
  import gmb_vec_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned ResponseDelayMax = 5;

  typedef enum int {
    OUTCOME_APPLIED,
    OUTCOME_AGE,
    OUTCOME_ADAPT,
    OUTCOME_INCOMPLETE,
    OUTCOME_BAND
  } outcome_e;

  typedef struct {
    logic [VecLineWidth-1:0] line;
    outcome_e                outcome;
  } expected_outcome_t;

  typedef struct {
    logic [VecLineWidth-1:0] line;
    logic [VecToneWidth-1:0] tone;
    logic [VecSeqWidth-1:0]  count;
    logic [15:0]             err_re;
    logic [15:0]             err_im;
  } sample_t;

  typedef struct {
    int unsigned                due;
    logic [VecPatternWidth-1:0] data;
  } pattern_rsp_t;

  typedef struct {
    int unsigned       due;
    gmb_vec_diag_row_t row;
  } diag_rsp_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Ports of the unit
  logic                                        s_err_tvalid;
  logic                                        s_err_tready;
  logic                [2*VecErrPartWidth-1:0] s_err_tdata;
  logic                [     VecLineWidth-1:0] s_err_tid;
  logic                [  VecErrUserWidth-1:0] s_err_tuser;
  logic                                        s_err_tlast;
  gmb_vec_live_t                               us_live;
  gmb_vec_live_t                               ds_live;
  gmb_vec_pilot_t                              us_pilot;
  gmb_vec_pilot_t                              ds_pilot;
  logic                [      VecSeqWidth-1:0] upd_sync_rd_count;
  gmb_vec_sync_entry_t                         sync_upd_entry;
  gmb_vec_sync_ref_t                           ds_sync_ref;
  logic                                        upd_us_pat_rd_valid;
  logic                                        us_upd_pat_rd_ready;
  logic                [     VecToneWidth-1:0] upd_us_pat_rd_tone;
  logic                                        us_upd_pat_rsp_valid;
  logic                [  VecPatternWidth-1:0] us_upd_pat_rsp_data;
  logic                                        upd_ds_pat_rd_valid;
  logic                                        ds_upd_pat_rd_ready;
  logic                [     VecToneWidth-1:0] upd_ds_pat_rd_tone;
  logic                                        ds_upd_pat_rsp_valid;
  logic                [  VecPatternWidth-1:0] ds_upd_pat_rsp_data;
  logic                                        mat_upd_err_valid;
  logic                [  VecRowAddrWidth-1:0] mat_upd_err_row;
  logic                [  VecSyncErrWidth-1:0] mat_upd_err_data;
  logic                                        mat_upd_done_valid;
  gmb_vec_sync_done_t                          mat_upd_done;
  logic                                        upd_mat_busy;
  logic                                        upd_us_coef_req_valid;
  logic                                        us_upd_coef_req_ready;
  gmb_vec_coef_req_t                           upd_us_coef_req;
  logic                                        upd_ds_coef_req_valid;
  logic                                        ds_upd_coef_req_ready;
  gmb_vec_coef_req_t                           upd_ds_coef_req;
  logic                                        upd_diag_req_valid;
  logic                                        diag_upd_req_ready;
  gmb_vec_diag_req_t                           upd_diag_req;
  logic                                        diag_upd_rsp_valid;
  gmb_vec_diag_row_t                           diag_upd_rsp_row;
  gmb_vec_upd_events_t                         upd_ctl_events;
  logic                                        upd_ctl_busy;

  gmb_vec_update u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_err_tvalid         (s_err_tvalid),
      .s_err_tready         (s_err_tready),
      .s_err_tdata          (s_err_tdata),
      .s_err_tid            (s_err_tid),
      .s_err_tuser          (s_err_tuser),
      .s_err_tlast          (s_err_tlast),
      .ctl_upd_us_live      (us_live),
      .ctl_upd_ds_live      (ds_live),
      .ctl_upd_us_pilot     (us_pilot),
      .ctl_upd_ds_pilot     (ds_pilot),
      .upd_sync_rd_count    (upd_sync_rd_count),
      .sync_upd_entry       (sync_upd_entry),
      .ds_upd_sync_ref      (ds_sync_ref),
      .upd_us_pat_rd_valid  (upd_us_pat_rd_valid),
      .us_upd_pat_rd_ready  (us_upd_pat_rd_ready),
      .upd_us_pat_rd_tone   (upd_us_pat_rd_tone),
      .us_upd_pat_rsp_valid (us_upd_pat_rsp_valid),
      .us_upd_pat_rsp_data  (us_upd_pat_rsp_data),
      .upd_ds_pat_rd_valid  (upd_ds_pat_rd_valid),
      .ds_upd_pat_rd_ready  (ds_upd_pat_rd_ready),
      .upd_ds_pat_rd_tone   (upd_ds_pat_rd_tone),
      .ds_upd_pat_rsp_valid (ds_upd_pat_rsp_valid),
      .ds_upd_pat_rsp_data  (ds_upd_pat_rsp_data),
      .mat_upd_err_valid    (mat_upd_err_valid),
      .mat_upd_err_row      (mat_upd_err_row),
      .mat_upd_err_data     (mat_upd_err_data),
      .mat_upd_done_valid   (mat_upd_done_valid),
      .mat_upd_done         (mat_upd_done),
      .upd_mat_busy         (upd_mat_busy),
      .upd_us_coef_req_valid(upd_us_coef_req_valid),
      .us_upd_coef_req_ready(us_upd_coef_req_ready),
      .upd_us_coef_req      (upd_us_coef_req),
      .upd_ds_coef_req_valid(upd_ds_coef_req_valid),
      .ds_upd_coef_req_ready(ds_upd_coef_req_ready),
      .upd_ds_coef_req      (upd_ds_coef_req),
      .upd_diag_req_valid   (upd_diag_req_valid),
      .diag_upd_req_ready   (diag_upd_req_ready),
      .upd_diag_req         (upd_diag_req),
      .diag_upd_rsp_valid   (diag_upd_rsp_valid),
      .diag_upd_rsp_row     (diag_upd_rsp_row),
      .upd_ctl_events       (upd_ctl_events),
      .upd_ctl_busy         (upd_ctl_busy)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Specification arithmetic
  function automatic longint sat_bits(input longint value, input int unsigned bits);
    longint max_value;
    max_value = (64'sd1 <<< (bits - 1)) - 1;
    if (value > max_value) return max_value;
    if (value < -max_value - 1) return -max_value - 1;
    return value;
  endfunction

  function automatic longint round_shift(input longint value, input int shift);
    if (shift <= 0) return value <<< (-shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int bit_length(input longint value);
    int length;
    length = 0;
    while (value != 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  function automatic longint rnd_div(input longint u, input longint q);
    longint magnitude;
    magnitude = (u < 0) ? -u : u;
    magnitude = (2 * magnitude + q) / (2 * q);
    return (u < 0) ? -magnitude : magnitude;
  endfunction

  function automatic gmb_vec_diag_row_t diag_row(input logic [31:0] d_re, input logic [31:0] d_im);
    gmb_vec_diag_row_t row;
    longint a, b, m, an, bn, q;
    int n, s;
    row = '0;
    row.d_re = d_re;
    row.d_im = d_im;
    a = longint'($signed(d_re));
    b = longint'($signed(d_im));
    if (a == 0 && b == 0) return row;
    m = (a < 0 ? -a : a) > (b < 0 ? -b : b) ? (a < 0 ? -a : a) : (b < 0 ? -b : b);
    n = bit_length(m);
    s = n - 15;
    if (s >= 0) begin
      an = a >>> s;
      bn = b >>> s;
    end else begin
      an = a <<< -s;
      bn = b <<< -s;
    end
    q = an * an + bn * bn;
    row.r_valid = 1'b1;
    row.r_re = 16'(rnd_div(an * (64'sd1 <<< 28), q));
    row.r_im = 16'(rnd_div(-bn * (64'sd1 <<< 28), q));
    row.r_exp = 6'(28 + s);
    return row;
  endfunction

  function automatic logic [VecRowWidth-1:0] sub_term(
      input logic [VecRowWidth-1:0] row, input int unsigned term, input longint delta_re,
      input longint delta_im);
    longint part_re, part_im;
    part_re = longint'($signed(row[32*term+:16]));
    part_im = longint'($signed(row[32*term+16+:16]));
    row[32*term+:16] = 16'(sat_bits(part_re - delta_re, 16));
    row[32*term+16+:16] = 16'(sat_bits(part_im - delta_im, 16));
    return row;
  endfunction

  // Stores as the unit sees them
  logic                [    VecRowWidth-1:0] ds_rows         [          VecRows];
  logic                [    VecRowWidth-1:0] us_rows         [          VecRows];
  logic                [               31:0] diag_re         [          VecRows];
  logic                [               31:0] diag_im         [          VecRows];
  logic                [    VecRowWidth-1:0] ds_rows_ref     [          VecRows];
  logic                [    VecRowWidth-1:0] us_rows_ref     [          VecRows];
  logic                [               31:0] diag_re_ref     [          VecRows];
  logic                [               31:0] diag_im_ref     [          VecRows];
  logic                [VecSyncErrWidth-1:0] sync_errors     [          VecRows];
  logic                [VecPatternWidth-1:0] ds_pattern      [      VecTonesMax];
  logic                [VecPatternWidth-1:0] us_pattern      [      VecTonesMax];
  gmb_vec_sync_entry_t                       sync_table      [VecSyncTableDepth];

  int unsigned                               ready_percent;
  int unsigned                               response_spread;
  int unsigned                               ds_requests;
  int unsigned                               us_requests;
  int unsigned                               diag_adds;
  int unsigned                               diag_reads;

  // Sync table, registered read
  always @(posedge clk) begin
    sync_upd_entry <= sync_table[upd_sync_rd_count[3:0]];
  end

  // Coefficient stores apply each request in acceptance order
  function automatic logic [VecRowWidth-1:0] apply_sub(input logic [VecRowWidth-1:0] row,
                                                       input gmb_vec_coef_req_t req);
    gmb_vec_delta_t delta;
    for (int unsigned term = 0; term < VecTerms; term++) begin
      if (req.term_en[term]) begin
        delta = req.data[term];
        row   = sub_term(row, term, longint'(delta.re), longint'(delta.im));
      end
    end
    return row;
  endfunction

  always @(posedge clk) begin
    ds_upd_coef_req_ready <= rst_n && ($urandom_range(99) < ready_percent);
    us_upd_coef_req_ready <= rst_n && ($urandom_range(99) < ready_percent);
    if (rst_n && upd_ds_coef_req_valid && ds_upd_coef_req_ready) begin
      if (upd_ds_coef_req.op != COEF_OP_SUB) fail("downstream request is not a SUB");
      ds_rows[upd_ds_coef_req.row] <= apply_sub(ds_rows[upd_ds_coef_req.row], upd_ds_coef_req);
      ds_requests <= ds_requests + 1;
    end
    if (rst_n && upd_us_coef_req_valid && us_upd_coef_req_ready) begin
      if (upd_us_coef_req.op != COEF_OP_SUB) fail("upstream request is not a SUB");
      if (!upd_mat_busy) fail("upstream coefficient request outside a walk");
      us_rows[upd_us_coef_req.row] <= apply_sub(us_rows[upd_us_coef_req.row], upd_us_coef_req);
      us_requests <= us_requests + 1;
    end
  end

  // Direct-path store: READ and ADD respond in acceptance order
  diag_rsp_t diag_responses[$];

  always @(posedge clk) begin
    diag_upd_req_ready <= rst_n && ($urandom_range(99) < ready_percent);
    diag_upd_rsp_valid <= 1'b0;
    if (!rst_n) begin
      diag_responses.delete();
    end else begin
      if (upd_diag_req_valid && diag_upd_req_ready) begin
        diag_rsp_t response;
        logic [VecRowAddrWidth-1:0] row;
        row = upd_diag_req.row;
        response.due = cycle + 1 + $urandom_range(response_spread);
        if (upd_diag_req.op == DIAG_OP_READ) begin
          response.row = diag_row(diag_re[row], diag_im[row]);
          diag_reads <= diag_reads + 1;
        end else if (upd_diag_req.op == DIAG_OP_ADD) begin
          logic [31:0] new_re, new_im;
          new_re = 32'(sat_bits(longint'($signed(diag_re[row])) + longint'(upd_diag_req.re), 32));
          new_im = 32'(sat_bits(longint'($signed(diag_im[row])) + longint'(upd_diag_req.im), 32));
          diag_re[row] <= new_re;
          diag_im[row] <= new_im;
          response.row = diag_row(new_re, new_im);
          diag_adds <= diag_adds + 1;
          if (!upd_mat_busy) fail("direct-path ADD outside a walk");
        end else begin
          fail("direct-path request is neither READ nor ADD");
        end
        diag_responses.push_back(response);
      end
      if (diag_responses.size() > 0 && diag_responses[0].due <= cycle) begin
        diag_upd_rsp_valid <= 1'b1;
        diag_upd_rsp_row   <= diag_responses[0].row;
        void'(diag_responses.pop_front());
      end
    end
  end

  // Pattern stores
  pattern_rsp_t ds_pattern_responses[$];
  pattern_rsp_t us_pattern_responses[$];

  always @(posedge clk) begin
    ds_upd_pat_rd_ready  <= rst_n && ($urandom_range(99) < ready_percent);
    us_upd_pat_rd_ready  <= rst_n && ($urandom_range(99) < ready_percent);
    ds_upd_pat_rsp_valid <= 1'b0;
    us_upd_pat_rsp_valid <= 1'b0;
    if (!rst_n) begin
      ds_pattern_responses.delete();
      us_pattern_responses.delete();
    end else begin
      if (upd_ds_pat_rd_valid && ds_upd_pat_rd_ready) begin
        ds_pattern_responses.push_back('{cycle + 1 + $urandom_range(response_spread),
                                       ds_pattern[upd_ds_pat_rd_tone]});
      end
      if (upd_us_pat_rd_valid && us_upd_pat_rd_ready) begin
        us_pattern_responses.push_back('{cycle + 1 + $urandom_range(response_spread),
                                       us_pattern[upd_us_pat_rd_tone]});
      end
      if (ds_pattern_responses.size() > 0 && ds_pattern_responses[0].due <= cycle) begin
        ds_upd_pat_rsp_valid <= 1'b1;
        ds_upd_pat_rsp_data  <= ds_pattern_responses[0].data;
        void'(ds_pattern_responses.pop_front());
      end
      if (us_pattern_responses.size() > 0 && us_pattern_responses[0].due <= cycle) begin
        us_upd_pat_rsp_valid <= 1'b1;
        us_upd_pat_rsp_data  <= us_pattern_responses[0].data;
        void'(us_pattern_responses.pop_front());
      end
    end
  end

  // Downstream reference: judge at acceptance, apply in order
  expected_outcome_t expected_outcomes[$];
  sample_t           samples          [$];
  int unsigned       gap_percent;
  int unsigned       outcome_counts   [5];

  function automatic logic pilot_bit(input gmb_vec_pilot_t pilot, input int unsigned line,
                                     input logic [VecSeqWidth-1:0] count,
                                     input logic [VecPilotLog2Width-1:0] pilot_log2);
    int unsigned index;
    index = int'(count) % (1 << pilot_log2);
    return pilot[line][index];
  endfunction

  function automatic void unit_point(input logic [VecPatternWidth-1:0] pattern, input logic pilot,
                                     input int unsigned line, output longint x_re,
                                     output longint x_im);
    x_re = (pattern[2*line] ^ pilot) ? -1 : 1;
    x_im = (pattern[2*line+1] ^ pilot) ? -1 : 1;
  endfunction

  function automatic outcome_e judge(input sample_t sample, output gmb_vec_sync_entry_t entry);
    logic [VecSeqWidth-1:0] age;
    entry = sync_table[sample.count[3:0]];
    age   = ds_sync_ref.count - sample.count;
    if (!entry.valid || entry.count != sample.count || age > 16'(ds_live.err_age)) begin
      return OUTCOME_AGE;
    end
    if (!entry.cfg.adapt_mask[sample.line]) return OUTCOME_ADAPT;
    if (!entry.complete) return OUTCOME_INCOMPLETE;
    if (sample.tone < entry.cfg.band_lo || sample.tone > entry.cfg.band_hi) return OUTCOME_BAND;
    return OUTCOME_APPLIED;
  endfunction

  task automatic apply_report(input sample_t sample, input gmb_vec_sync_entry_t entry);
    longint e_re, e_im, x_re, x_im, g_re, g_im;
    int shift;
    int unsigned last;
    logic pilot;
    e_re  = longint'($signed(sample.err_re));
    e_im  = longint'($signed(sample.err_im));
    shift = int'(ds_live.sync_scale) + 1 + int'(entry.cfg.step[sample.line]) - 14;
    last  = sample.tone + (1 << entry.cfg.decim) - 1;
    if (last > entry.cfg.band_hi) last = entry.cfg.band_hi;
    for (int unsigned column = 0; column < VecLines; column++) begin
      if (column == sample.line || !entry.cfg.vec_mask[column]) continue;
      pilot = pilot_bit(ds_pilot, column, sample.count, ds_live.pilot_log2);
      unit_point(ds_pattern[sample.tone], pilot, column, x_re, x_im);
      g_re = e_re * x_re + e_im * x_im;
      g_im = e_im * x_re - e_re * x_im;
      for (int unsigned tone = sample.tone; tone <= last; tone++) begin
        int unsigned row;
        row = tone * VecLines + sample.line;
        ds_rows_ref[row] = sub_term(
            ds_rows_ref[row],
            line_term(
                sample.line, column
            ),
            round_shift(
                g_re, shift
            ),
            round_shift(
                g_im, shift)
        );
      end
    end
  endtask

  // Report driver
  // A sample waiting in reset is offered all through it.
  int unsigned last_take_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_err_tvalid <= (samples.size() > 0);
      if (samples.size() > 0) begin
        s_err_tid   <= samples[0].line;
        s_err_tdata <= {samples[0].err_im, samples[0].err_re};
        s_err_tuser <= {samples[0].count, samples[0].tone};
      end
    end else begin
      if (s_err_tvalid && s_err_tready) begin
        sample_t sample;
        gmb_vec_sync_entry_t entry;
        outcome_e outcome;
        last_take_cycle <= cycle;
        sample  = samples.pop_front();
        outcome = judge(sample, entry);
        expected_outcomes.push_back('{sample.line, outcome});
        if (outcome == OUTCOME_APPLIED) apply_report(sample, entry);
      end
      if (!s_err_tvalid || s_err_tready) begin
        if (samples.size() > 0 && $urandom_range(99) >= gap_percent) begin
          s_err_tvalid <= 1'b1;
          s_err_tid    <= samples[0].line;
          s_err_tdata  <= {samples[0].err_im, samples[0].err_re};
          s_err_tuser  <= {samples[0].count, samples[0].tone};
          s_err_tlast  <= ($urandom_range(7) == 0);
        end else begin
          s_err_tvalid <= 1'b0;
        end
      end
    end
  end

  // Outcome monitor
  always @(posedge clk) begin
    if (rst_n) begin
      gmb_vec_mask_t fields [5];
      int unsigned   pulses;
      fields[OUTCOME_APPLIED] = upd_ctl_events.applied;
      fields[OUTCOME_AGE] = upd_ctl_events.drop_age;
      fields[OUTCOME_ADAPT] = upd_ctl_events.drop_adapt;
      fields[OUTCOME_INCOMPLETE] = upd_ctl_events.drop_incomplete;
      fields[OUTCOME_BAND] = upd_ctl_events.drop_band;
      pulses = 0;
      for (int unsigned kind = 0; kind < 5; kind++) pulses += $countones(fields[kind]);
      if (pulses > 1) fail("more than one outcome pulse in a cycle");
      for (int unsigned kind = 0; kind < 5; kind++) begin
        for (int unsigned line = 0; line < VecLines; line++) begin
          if (fields[kind][line]) begin
            checks++;
            outcome_counts[kind]++;
            if (expected_outcomes.size() == 0) begin
              fail($sformatf("outcome %0d of line %0d without a sample", kind, line));
            end else begin
              expected_outcome_t expected;
              expected = expected_outcomes.pop_front();
              if (expected.line != line || expected.outcome != outcome_e'(kind)) begin
                fail($sformatf(
                     "outcome %0d line %0d, expected %0d line %0d",
                     kind,
                     line,
                     expected.outcome,
                     expected.line
                     ));
              end
            end
          end
        end
      end
    end
  end

  // Matrix side of the upstream walk
  int unsigned sync_skips;
  int unsigned sync_dones;

  always @(posedge clk) begin
    if (rst_n && upd_ctl_events.sync_skip) sync_skips <= sync_skips + 1;
    if (rst_n && upd_ctl_events.sync_done) sync_dones <= sync_dones + 1;
    if (upd_ctl_busy !== upd_mat_busy) fail("the two busy outputs differ");
  end

  task automatic write_errors(input gmb_vec_cfg_t cfg, input int unsigned gap_max);
    int unsigned last;
    last = (1 << (cfg.log2n - 1)) - 1;
    if (cfg.band_hi < last) last = cfg.band_hi;
    for (int unsigned tone = cfg.band_lo; tone <= last; tone++) begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        logic [VecSyncErrWidth-1:0] value;
        if (!cfg.vec_mask[line]) continue;
        value = {$urandom(), $urandom()};
        if ($urandom_range(15) == 0) value[31:0] = 32'h8000_0000;
        if ($urandom_range(15) == 0) value[63:32] = 32'h7fff_ffff;
        if ($urandom_range(3) == 0)
          value = {{20{value[63]}}, value[43:32], {20{value[31]}}, value[11:0]};
        sync_errors[tone*VecLines+line] = value;
        @(posedge clk);
        mat_upd_err_valid <= 1'b1;
        mat_upd_err_row   <= VecRowAddrWidth'(tone * VecLines + line);
        mat_upd_err_data  <= value;
        @(posedge clk);
        mat_upd_err_valid <= 1'b0;
        repeat ($urandom_range(gap_max)) @(posedge clk);
      end
    end
  endtask

  task automatic pulse_done(input logic skipped, input logic complete,
                            input logic [VecSeqWidth-1:0] count, input gmb_vec_cfg_t cfg);
    @(posedge clk);
    mat_upd_done_valid    <= 1'b1;
    mat_upd_done.skipped  <= skipped;
    mat_upd_done.complete <= complete;
    mat_upd_done.count    <= count;
    mat_upd_done.cfg      <= cfg;
    @(posedge clk);
    mat_upd_done_valid <= 1'b0;
  endtask

  // Reference walk on the reference copies
  task automatic walk_reference(input logic [VecSeqWidth-1:0] count, input gmb_vec_cfg_t cfg);
    int unsigned top;
    top = (1 << (cfg.log2n - 1)) - 1;
    if (cfg.band_hi < top) top = cfg.band_hi;
    for (int unsigned tone = cfg.band_lo; tone <= top; tone += (1 << cfg.decim)) begin
      gmb_vec_diag_row_t recip[VecLines];
      int unsigned last;
      last = tone + (1 << cfg.decim) - 1;
      if (last > cfg.band_hi) last = cfg.band_hi;
      for (int unsigned line = 0; line < VecLines; line++) begin
        recip[line] = diag_row(diag_re_ref[tone*VecLines+line], diag_im_ref[tone*VecLines+line]);
      end
      for (int unsigned line = 0; line < VecLines; line++) begin
        longint e_re, e_im;
        if (!cfg.vec_mask[line]) continue;
        e_re = longint'($signed(sync_errors[tone*VecLines+line][31:0]));
        e_im = longint'($signed(sync_errors[tone*VecLines+line][63:32]));
        for (int unsigned column = 0; column < VecLines; column++) begin
          longint x_re, x_im, g_re, g_im, v_re, v_im, r_re, r_im;
          int shift;
          if (!cfg.vec_mask[column]) continue;
          unit_point(us_pattern[tone], pilot_bit(us_pilot, column, count, us_live.pilot_log2),
                     column, x_re, x_im);
          g_re = e_re * x_re + e_im * x_im;
          g_im = e_im * x_re - e_re * x_im;
          if (column == line) begin
            for (int unsigned row_tone = tone; row_tone <= last; row_tone++) begin
              int unsigned row;
              row = row_tone * VecLines + line;
              diag_re_ref[row] = 32'(sat_bits(
                  longint'($signed(
                      diag_re_ref[row]
                  )) + ((g_re + (64'sd1 <<< cfg.dstep[line])) >>> (cfg.dstep[line] + 1)),
                  32
              ));
              diag_im_ref[row] = 32'(sat_bits(
                  longint'($signed(
                      diag_im_ref[row]
                  )) + ((g_im + (64'sd1 <<< cfg.dstep[line])) >>> (cfg.dstep[line] + 1)),
                  32
              ));
            end
          end else if (cfg.adapt_mask[line] && recip[column].r_valid) begin
            r_re  = longint'(recip[column].r_re);
            r_im  = longint'(recip[column].r_im);
            v_re  = g_re * r_re - g_im * r_im;
            v_im  = g_re * r_im + g_im * r_re;
            shift = int'(recip[column].r_exp) - 13 + int'(cfg.step[line]);
            for (int unsigned row_tone = tone; row_tone <= last; row_tone++) begin
              int unsigned row;
              row = row_tone * VecLines + line;
              us_rows_ref[row] = sub_term(
                  us_rows_ref[row],
                  line_term(
                      line, column
                  ),
                  round_shift(
                      v_re, shift
                  ),
                  round_shift(
                      v_im, shift)
              );
            end
          end
        end
      end
    end
  endtask

  // Comparison of every store word with its reference
  task automatic snapshot();
    for (int unsigned row = 0; row < VecRows; row++) begin
      ds_rows_ref[row] = ds_rows[row];
      us_rows_ref[row] = us_rows[row];
      diag_re_ref[row] = diag_re[row];
      diag_im_ref[row] = diag_im[row];
    end
  endtask

  task automatic compare_stores(input string phase);
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned row = 0; row < VecRows; row++) begin
      if (ds_rows[row] !== ds_rows_ref[row]) begin
        if (mismatches < 8) begin
          $display("%s: downstream row %0d tone %0d is %h, expected %h", phase, row, row / 4,
                   ds_rows[row], ds_rows_ref[row]);
        end
        mismatches++;
      end
      if (us_rows[row] !== us_rows_ref[row]) begin
        if (mismatches < 8) begin
          $display("%s: upstream row %0d tone %0d is %h, expected %h", phase, row, row / 4,
                   us_rows[row], us_rows_ref[row]);
        end
        mismatches++;
      end
      if (diag_re[row] !== diag_re_ref[row] || diag_im[row] !== diag_im_ref[row]) begin
        if (mismatches < 8) begin
          $display("%s: direct path %0d is %h %h, expected %h %h", phase, row, diag_re[row],
                   diag_im[row], diag_re_ref[row], diag_im_ref[row]);
        end
        mismatches++;
      end
      checks += 3;
    end
    if (mismatches != 0) fail($sformatf("%s: %0d store words differ", phase, mismatches));
  endtask

  // Random configuration of a set
  function automatic gmb_vec_cfg_t random_cfg(input logic [VecLog2nWidth-1:0] log2n);
    gmb_vec_cfg_t cfg;
    int unsigned low, high;
    cfg.vec_mask = 4'($urandom_range(1, 15));
    cfg.adapt_mask = 4'($urandom());
    cfg.log2n = log2n;
    low = $urandom_range(1 << (log2n - 1));
    high = $urandom_range(low, VecTonesMax - 1);
    if ($urandom_range(3) == 0) high = VecTonesMax - 1;
    if ($urandom_range(3) == 0) low = 0;
    cfg.band_lo = 12'(low);
    cfg.band_hi = 12'(high);
    for (int unsigned line = 0; line < VecLines; line++) begin
      cfg.step[line]  = 4'($urandom());
      cfg.dstep[line] = 4'($urandom());
    end
    cfg.decim = 3'($urandom());
    return cfg;
  endfunction

  // Downstream phase: a table of recent sync sets and reports against it
  task automatic run_reports(input int unsigned count_samples, input string phase);
    logic [VecSeqWidth-1:0] base;
    // The table and the reference change only between samples, away from
    // the clock edge.
    wait_reports_done();
    @(negedge clk);
    base = 16'($urandom());
    ds_sync_ref.count = base + 16'd15 + 16'($urandom_range(0, 3));
    ds_live.err_age = 4'(($urandom_range(3) == 0) ? $urandom_range(0, 15) : $urandom_range(12, 15));
    ds_live.sync_scale = 4'($urandom());
    ds_live.pilot_log2 = 4'($urandom_range(0, 8));
    for (int unsigned offset = 0; offset < VecSyncTableDepth; offset++) begin
      gmb_vec_sync_entry_t entry;
      entry.valid = ($urandom_range(7) != 0);
      entry.count = base + 16'(offset);
      if ($urandom_range(7) == 0) entry.count = entry.count - 16'd16;
      entry.complete = ($urandom_range(4) != 0);
      entry.cfg = random_cfg(4'($urandom_range(VecLog2nMin, VecLog2nMax)));
      if ($urandom_range(2) != 0) entry.cfg.adapt_mask = 4'hf;
      sync_table[entry.count[3:0]] = entry;
    end
    for (int unsigned index = 0; index < count_samples; index++) begin
      sample_t sample;
      gmb_vec_sync_entry_t entry;
      sample.line = 2'($urandom());
      sample.count = base + 16'($urandom_range(0, 17));
      entry = sync_table[sample.count[3:0]];
      case ($urandom_range(
          7
      ))
        0: sample.tone = entry.cfg.band_lo;
        1: sample.tone = entry.cfg.band_hi;
        2: sample.tone = entry.cfg.band_hi - 12'($urandom_range(3));
        3: sample.tone = entry.cfg.band_lo - 1'b1;
        4: sample.tone = entry.cfg.band_hi + 1'b1;
        default: sample.tone = 12'($urandom());
      endcase
      sample.err_re = 16'($urandom());
      sample.err_im = 16'($urandom());
      if ($urandom_range(9) == 0) sample.err_re = 16'h8000;
      if ($urandom_range(9) == 0) sample.err_im = 16'h7fff;
      samples.push_back(sample);
    end
    while (samples.size() != 0) @(posedge clk);
    wait_reports_done();
    $display("%s: %0d samples, outcomes %0d/%0d/%0d/%0d/%0d, %0d downstream requests", phase,
             count_samples, outcome_counts[0], outcome_counts[1], outcome_counts[2],
             outcome_counts[3], outcome_counts[4], ds_requests);
  endtask

  task automatic wait_reports_done();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (s_err_tvalid || expected_outcomes.size() != 0 || upd_ds_coef_req_valid ||
          upd_ds_pat_rd_valid) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    if (expected_outcomes.size() != 0) fail("samples left without an outcome");
  endtask

  task automatic wait_walk_done();
    @(posedge clk);
    while (upd_mat_busy !== 1'b0) @(posedge clk);
    repeat (ResponseDelayMax + 4) @(posedge clk);
  endtask

  // Upstream phase: errors written by the matrix, then one walk
  logic walk_interfered;

  task automatic run_walk(input gmb_vec_cfg_t cfg, input string phase);
    logic [VecSeqWidth-1:0] count;
    int unsigned dones;
    int unsigned issued;
    count = 16'($urandom());
    us_live.pilot_log2 = 4'($urandom_range(0, 8));
    write_errors(cfg, 2);
    walk_reference(count, cfg);
    dones  = sync_dones;
    issued = us_requests;
    pulse_done(1'b0, 1'b1, count, cfg);
    @(posedge clk);
    if (upd_mat_busy !== 1'b1) fail($sformatf("%s: busy not raised by a complete set", phase));
    if (walk_interfered) begin
      // Errors of tones the walk never reads, written at the full rate
      // while it runs, so every other RAM cycle belongs to the matrix.
      while (upd_mat_busy === 1'b1) begin
        mat_upd_err_valid <= 1'b1;
        mat_upd_err_row <= VecRowAddrWidth'((4000 + $urandom_range(
            95
        )) * VecLines + $urandom_range(
            3
        ));
        mat_upd_err_data <= {$urandom(), $urandom()};
        @(posedge clk);
        mat_upd_err_valid <= 1'b0;
        @(posedge clk);
      end
    end
    wait_walk_done();
    if (sync_dones != dones + 1) fail($sformatf("%s: no sync_done pulse", phase));
    $display("%s: vec %b adapt %b band %0d..%0d decim %0d log2n %0d, %0d requests", phase,
             cfg.vec_mask, cfg.adapt_mask, cfg.band_lo, cfg.band_hi, cfg.decim, cfg.log2n,
             us_requests - issued);
  endtask

  // Reset in mid-traffic; the stores keep what they took
  task automatic pulse_reset();
    sample_t sample;
    int unsigned release_cycle;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (s_err_tready !== 1'b0) fail("s_err_tready high in reset");
    if (upd_mat_busy !== 1'b0) fail("busy high in reset");
    samples.delete();
    expected_outcomes.delete();
    snapshot();
    sample.line   = 2'd2;
    sample.count  = sync_table[5].count;
    sample.tone   = 12'd40;
    sample.err_re = 16'd300;
    sample.err_im = 16'd5;
    samples.push_back(sample);
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    repeat (3) @(posedge clk);
    if (last_take_cycle != release_cycle + 1) begin
      fail($sformatf(
           "sample offered in reset taken %0d cycles after the release",
           last_take_cycle - release_cycle
           ));
    end
    wait_reports_done();
  endtask

  // Rates with stores that never refuse and answer in one cycle
  task automatic measure_rates();
    gmb_vec_sync_entry_t entry;
    gmb_vec_cfg_t cfg;
    int unsigned start;
    int unsigned requests;
    sample_t sample;

    ready_percent = 100;
    gap_percent = 0;
    response_spread = 0;
    wait_reports_done();
    @(negedge clk);
    entry.valid = 1'b1;
    entry.count = 16'h1234;
    entry.complete = 1'b1;
    entry.cfg = random_cfg(4'd13);
    entry.cfg.vec_mask = 4'hf;
    entry.cfg.adapt_mask = 4'hf;
    entry.cfg.band_lo = 12'd0;
    entry.cfg.band_hi = 12'd4095;
    entry.cfg.decim = 3'd0;
    sync_table[4] = entry;
    ds_sync_ref.count = 16'h1234;
    ds_live.err_age = 4'd4;
    sample.line = 2'd1;
    sample.count = 16'h1234;
    sample.tone = 12'd100;
    sample.err_re = 16'd1000;
    sample.err_im = -16'sd1000;

    // Latency of one sample
    samples.push_back(sample);
    while (!(s_err_tvalid && s_err_tready)) @(posedge clk);
    start = cycle;
    while (!upd_ds_coef_req_valid) @(posedge clk);
    $display("rate: report sample taken to its first request: %0d cycles", cycle - start);
    wait_reports_done();

    // Back-to-back samples
    requests = ds_requests;
    for (int unsigned index = 0; index < 64; index++) begin
      sample.tone = 12'(index * 7);
      samples.push_back(sample);
    end
    while (!(s_err_tvalid && s_err_tready)) @(posedge clk);
    start = cycle;
    while (ds_requests < requests + 64) @(posedge clk);
    $display("rate: 64 samples at DECIM 0 in %0d cycles", cycle - start);
    wait_reports_done();

    // Walks
    for (int unsigned walk = 0; walk < 3; walk++) begin
      cfg = random_cfg(4'd9);
      cfg.vec_mask = 4'hf;
      cfg.adapt_mask = (walk == 2) ? 4'h0 : 4'hf;
      cfg.band_lo = 12'd0;
      cfg.band_hi = 12'd255;
      cfg.decim = (walk == 1) ? 3'd2 : 3'd0;
      write_errors(cfg, 0);
      walk_reference(16'd9, cfg);
      pulse_done(1'b0, 1'b1, 16'd9, cfg);
      start = cycle;
      wait_walk_done();
      $display("rate: walk of %0d tones, four lines, adapt %b, DECIM %0d: %0d cycles",
               256 >> cfg.decim, cfg.adapt_mask, cfg.decim, cycle - start - ResponseDelayMax - 5);
    end
    compare_stores("rates");
  endtask

  initial begin
    gmb_vec_cfg_t cfg;
    int unsigned  skips;

    // Reset with a falling edge, as at power-on, so that every flop with an
    // asynchronous reset is cleared before the first clock edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    ready_percent = 60;
    gap_percent = 30;
    response_spread = ResponseDelayMax;
    walk_interfered = 1'b0;
    mat_upd_err_valid = 1'b0;
    mat_upd_done_valid = 1'b0;
    mat_upd_done = '0;
    us_live = '0;
    ds_live = '0;
    ds_sync_ref = '0;
    for (int unsigned line = 0; line < VecLines; line++) begin
      for (int unsigned word = 0; word < VecPilotLength / 32; word++) begin
        us_pilot[line][32*word+:32] = $urandom();
        ds_pilot[line][32*word+:32] = $urandom();
      end
    end
    for (int unsigned tone = 0; tone < VecTonesMax; tone++) begin
      ds_pattern[tone] = 8'($urandom());
      us_pattern[tone] = 8'($urandom());
    end
    for (int unsigned row = 0; row < VecRows; row++) begin
      ds_rows[row] = {$urandom(), $urandom(), $urandom()};
      us_rows[row] = {$urandom(), $urandom(), $urandom()};
      diag_re[row] = $urandom() >> $urandom_range(31);
      diag_im[row] = $urandom() >> $urandom_range(31);
      if ($urandom_range(1)) diag_re[row] = -diag_re[row];
      if ($urandom_range(1)) diag_im[row] = -diag_im[row];
      if ($urandom_range(7) == 0) begin
        diag_re[row] = '0;
        diag_im[row] = '0;
      end
    end
    for (int unsigned slot = 0; slot < VecSyncTableDepth; slot++) sync_table[slot] = '0;
    repeat (3) @(posedge clk);
    if (s_err_tready !== 1'b0) fail("s_err_tready high in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    snapshot();

    // Reports of every outcome, first with a busy store, then with a quick one
    run_reports(400, "reports slow store");
    compare_stores("reports slow store");
    ready_percent = 95;
    gap_percent   = 0;
    run_reports(400, "reports fast store");
    compare_stores("reports fast store");
    ready_percent = 60;
    gap_percent = 30;

    // Upstream walks
    cfg = random_cfg(4'd9);
    cfg.vec_mask = 4'hf;
    cfg.adapt_mask = 4'b1011;
    cfg.band_lo = 12'd0;
    cfg.band_hi = 12'd150;
    cfg.decim = 3'd0;
    walk_interfered = 1'b1;
    run_walk(cfg, "walk four lines");
    walk_interfered = 1'b0;
    compare_stores("walk four lines");

    cfg = random_cfg(4'd9);
    cfg.vec_mask = 4'b1101;
    cfg.adapt_mask = 4'b1111;
    cfg.band_lo = 12'd3;
    cfg.band_hi = 12'd300;
    cfg.decim = 3'd2;
    run_walk(cfg, "walk decimated past N/2");
    compare_stores("walk decimated past N/2");

    cfg = random_cfg(4'd10);
    cfg.vec_mask = 4'b0110;
    cfg.band_lo = 12'd500;
    cfg.band_hi = 12'd511;
    cfg.decim = 3'd3;
    run_walk(cfg, "walk two lines band edge");
    compare_stores("walk two lines band edge");

    cfg = random_cfg(4'd9);
    cfg.band_lo = 12'd300;
    cfg.band_hi = 12'd400;
    run_walk(cfg, "walk without a base tone");
    compare_stores("walk without a base tone");

    // Sets that make no walk
    skips = sync_skips;
    pulse_done(1'b1, 1'b1, 16'd5, cfg);
    pulse_done(1'b0, 1'b0, 16'd6, cfg);
    repeat (4) @(posedge clk);
    if (upd_mat_busy !== 1'b0) fail("busy after a skipped or incomplete set");
    if (sync_skips != skips + 1) fail("skipped set not counted once");
    compare_stores("sets without a walk");

    // Busy from a set's first error write: a skipped set finishing in between
    // keeps it, an incomplete set's done ends it, a complete one walks.
    cfg = random_cfg(4'd9);
    cfg.vec_mask = 4'hf;
    cfg.band_lo = 12'd0;
    cfg.band_hi = 12'd20;
    cfg.decim = 3'd0;
    write_errors(cfg, 1);
    @(posedge clk);
    if (upd_mat_busy !== 1'b1) fail("busy not raised by error writes");
    skips = sync_skips;
    pulse_done(1'b1, 1'b1, 16'd40, cfg);
    repeat (3) @(posedge clk);
    if (upd_mat_busy !== 1'b1) fail("a skipped set ended the error window");
    if (sync_skips != skips + 1) fail("skipped set in the error window not counted");
    pulse_done(1'b0, 1'b0, 16'd41, cfg);
    repeat (3) @(posedge clk);
    if (upd_mat_busy !== 1'b0) fail("an incomplete set left busy high");
    compare_stores("incomplete set after error writes");
    begin
      logic [VecSeqWidth-1:0] count;
      int unsigned dones;
      count = 16'($urandom());
      write_errors(cfg, 0);
      walk_reference(count, cfg);
      pulse_done(1'b1, 1'b1, 16'd42, cfg);
      dones = sync_dones;
      pulse_done(1'b0, 1'b1, count, cfg);
      wait_walk_done();
      if (sync_dones != dones + 1) fail("no walk after a skipped set in the error window");
    end
    compare_stores("walk after a skipped set in the error window");

    // A complete set while a walk runs is skipped
    cfg = random_cfg(4'd9);
    cfg.vec_mask = 4'hf;
    cfg.band_lo = 12'd0;
    cfg.band_hi = 12'd60;
    cfg.decim = 3'd0;
    write_errors(cfg, 0);
    begin
      logic [VecSeqWidth-1:0] count;
      count = 16'($urandom());
      walk_reference(count, cfg);
      skips = sync_skips;
      pulse_done(1'b0, 1'b1, count, cfg);
      repeat (5) @(posedge clk);
      pulse_done(1'b0, 1'b1, count + 1'b1, cfg);
      wait_walk_done();
      if (sync_skips != skips + 1) fail("set during a walk not counted as skipped");
    end
    compare_stores("set during a walk");

    // Reports and a walk at once, on their own ports
    cfg = random_cfg(4'd9);
    cfg.band_hi = 12'd255;
    cfg.decim = 3'($urandom_range(2));
    fork
      run_walk(cfg, "walk beside reports");
      run_reports(300, "reports beside a walk");
    join
    compare_stores("reports and walk");

    // Reset during reports and during a walk, then both again
    ready_percent = 40;
    cfg = random_cfg(4'd9);
    cfg.vec_mask = 4'hf;
    cfg.band_lo = 12'd0;
    cfg.band_hi = 12'd255;
    write_errors(cfg, 0);
    for (int unsigned index = 0; index < 200; index++) begin
      sample_t sample;
      sample.line   = 2'($urandom());
      sample.count  = sync_table[$urandom_range(VecSyncTableDepth-1)].count;
      sample.tone   = 12'($urandom());
      sample.err_re = 16'($urandom());
      sample.err_im = 16'($urandom());
      samples.push_back(sample);
    end
    pulse_done(1'b0, 1'b1, 16'd77, cfg);
    repeat (300) @(posedge clk);
    if (upd_mat_busy !== 1'b1) fail("walk not running before the reset");
    pulse_reset();
    ready_percent = 60;
    run_reports(200, "reports after reset");
    cfg = random_cfg(4'd9);
    cfg.band_hi = 12'd255;
    run_walk(cfg, "walk after reset");
    compare_stores("after reset");

    measure_rates();

    $display("%0d checks, %0d errors, %0d diag reads, %0d diag adds", checks, errors, diag_reads,
             diag_adds);
    if (errors == 0 && checks > 1000) begin
      $display("GMB-RESULT PASS vec_update checks=%0d", checks);
    end else begin
      $display("GMB-RESULT FAIL vec_update");
      $error("vec_update failed");
    end
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $display("GMB-RESULT FAIL vec_update watchdog");
      $fatal(1, "watchdog at cycle %0d", cycle);
    end
  end

endmodule
