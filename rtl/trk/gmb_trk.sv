// Pilot tracker
//
// Kept TEQ samples feed a Goertzel engine that forms two pilot bins per line
// and symbol. A tag watcher decides which symbols count and when requests have
// applied, and one shared sequencer turns each symbol's bins into a timing
// error, a VCXO word, slip and stuff requests and the rotor slope for the FEQ.

module gmb_trk
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2
) (
    input logic clk,
    input logic rst_n,

    input logic          teq_buf_valid,
    input gmb_teq_beat_t teq_buf_beat,

    input gmb_line_cfg_t   [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    input  logic         ctl_trk_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         trk_ctl_tbl_ack,
    output gmb_tbl_rsp_t trk_ctl_tbl_rsp,

    output logic [NUM_LINES-1:0]                 trk_ctl_slip,
    output logic [NUM_LINES-1:0]                 trk_ctl_stuff,
    output logic [NUM_LINES-1:0][SlopeWidth-1:0] trk_ctl_slope,
    output logic [NUM_LINES-1:0][ VcxoWidth-1:0] trk_ctl_vcxo_word,
    output logic [NUM_LINES-1:0]                 trk_ctl_vcxo_update,
    output logic [NUM_LINES-1:0]                 trk_ctl_lock,
    output logic [NUM_LINES-1:0][  SeqWidth-1:0] trk_ctl_lock_seq,
    output logic [NUM_LINES-1:0]                 trk_ctl_lock_lost
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;
  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned KeptCountWidth = $clog2(SAMPLES_PER_BEAT + 1);
  localparam int unsigned BinsDepth = 4;
  localparam int unsigned BinsFillWidth = $clog2(BinsDepth + 1);

  // Each line can have a symbol and a restart waiting
  localparam int unsigned RecordDepth = 2 * BinsDepth;
  localparam int unsigned RecordFillWidth = $clog2(RecordDepth + 1);

  trk_line_cfg_t  [      NUM_LINES-1:0]                 loop_cfg;
  trk_line_stat_t [      NUM_LINES-1:0]                 loop_stat;
  trk_coef_t      [      NUM_LINES-1:0][ PilotsMax-1:0] coef;
  logic           [      NUM_LINES-1:0][Log2nWidth-1:0] coef_log2n;
  logic           [      NUM_LINES-1:0]                 coef_busy;
  logic           [      NUM_LINES-1:0]                 line_armed;
  logic           [      NUM_LINES-1:0]                 pilot_write;
  logic           [      NUM_LINES-1:0][Log2nWidth-1:0] frame_log2n;
  logic           [      NUM_LINES-1:0]                 loop_enable;
  trk_pilot_cfg_t [      NUM_LINES-1:0][ PilotsMax-1:0] pilot_cfg;

  logic           [      NUM_LINES-1:0]                 loop_active;
  logic           [      NUM_LINES-1:0]                 loop_running;
  logic           [      NUM_LINES-1:0]                 loop_slip_pending;
  logic           [      NUM_LINES-1:0]                 loop_stuff_pending;

  logic                                                 gz_valid;
  gz_entry_t                                            gz_entry;
  logic                                                 gz_ready;
  logic                                                 gz_drop;
  logic           [ LineIndexWidth-1:0]                 gz_line;
  logic           [      NUM_LINES-1:0]                 gz_fresh_q;
  logic           [ KeptCountWidth-1:0]                 gz_kept_count;
  logic           [       DropsWidth:0]                 drop_sum;
  logic           [      NUM_LINES-1:0][DropsWidth-1:0] drop_count_q;
  coef_t          [      NUM_LINES-1:0][ PilotsMax-1:0] coef_cos;
  coef_t          [      NUM_LINES-1:0][ PilotsMax-1:0] coef_sin;
  logic                                                 bin_valid;
  logic           [      LineWidth-1:0]                 bin_line;
  logic                                                 bin_pilot;
  logic                                                 bin_imag;
  bin_t                                                 bin_value;

  logic                                                 watch_end_valid;
  trk_sym_end_t                                         watch_end_record;
  logic                                                 start_valid;
  logic           [ LineIndexWidth-1:0]                 start_line;
  logic           [       SeqWidth-1:0]                 start_seq;
  logic signed    [                1:0]                 start_move;
  logic                                                 start_clear;
  logic                                                 start_refused;

  trk_bins_t                                            bins_build_q;
  logic                                                 bins_push_q;
  logic                                                 record_ready;
  logic                                                 record_valid;
  trk_sym_end_t                                         record;
  logic                                                 record_pop;
  logic           [RecordFillWidth-1:0]                 record_fill;
  logic                                                 bins_in_ready;
  logic                                                 bins_valid;
  trk_bins_t                                            sym_bins;
  logic                                                 bins_pop;
  logic           [  BinsFillWidth-1:0]                 bins_fill;

  // Seen by the bound checker only
  logic                                                 unused_flow;
  assign unused_flow = ^{
      gz_ready, bin_line, record_ready, bins_in_ready, record_fill, bins_fill, loop_running
  };

  // Line controls
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      loop_enable[line] = ctl_line_cfg[line].track && ctl_line_cfg[line].enable;
      frame_log2n[line] = tim_ctl_status[line].log2n;
      pilot_cfg[line]   = loop_cfg[line].pilot;
      for (int pilot = 0; pilot < PilotsMax; pilot++) begin
        coef_cos[line][pilot] = coef[line][pilot].cos;
        coef_sin[line][pilot] = coef[line][pilot].sin;
      end
    end
  end

  gmb_trk_regs #(
      .NUM_LINES(NUM_LINES)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_trk_tbl_valid(ctl_trk_tbl_valid),
      .ctl_tbl_req      (ctl_tbl_req),
      .trk_ctl_tbl_ack  (trk_ctl_tbl_ack),
      .trk_ctl_tbl_rsp  (trk_ctl_tbl_rsp),
      .loop_stat        (loop_stat),
      .coef             (coef),
      .drop_count       (drop_count_q),
      .loop_cfg         (loop_cfg),
      .pilot_write      (pilot_write)
  );

  gmb_trk_coef #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .pilot_cfg  (pilot_cfg),
      .pilot_write(pilot_write),
      .frame_log2n(frame_log2n),
      .coef       (coef),
      .coef_log2n (coef_log2n),
      .coef_busy  (coef_busy)
  );

  // Kept samples to the Goertzel engine
  assign gz_line = LineIndexWidth'(teq_buf_beat.tag[0].line);

  always_comb begin
    logic fresh;
    gz_valid = 1'b0;
    gz_entry = '0;
    gz_entry.line = teq_buf_beat.tag[0].line;
    gz_kept_count = '0;
    fresh = gz_fresh_q[gz_line&LineMask];
    for (int j = 0; j < SAMPLES_PER_BEAT; j++) begin
      gz_entry.sample[j].kept = teq_buf_beat.tag[j].keep;
      gz_entry.sample[j].first = teq_buf_beat.tag[j].first_kept ||
          (fresh && teq_buf_beat.tag[j].keep);
      gz_entry.sample[j].last = teq_buf_beat.tag[j].last_kept;
      gz_entry.sample[j].value = teq_buf_beat.sample[j];
      gz_valid = gz_valid || (teq_buf_valid && teq_buf_beat.tag[j].keep);
      gz_kept_count = gz_kept_count + KeptCountWidth'(teq_buf_beat.tag[j].keep);
      if (teq_buf_beat.tag[j].keep) begin
        fresh = 1'b0;
      end
    end
  end

  // Above the contracted rate the queue can fill. We drop the whole beat and
  // count its kept samples, and the watcher keeps the symbol from being
  // measured. The next beat of the line that gets in starts its states from
  // zero, because the recursion is bounded only over one symbol.
  assign gz_drop  = gz_valid && !gz_ready;
  assign drop_sum = {1'b0, drop_count_q[gz_line&LineMask]} + (DropsWidth + 1)'(gz_kept_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gz_fresh_q   <= '0;
      drop_count_q <= '0;
    end else if (gz_valid) begin
      gz_fresh_q[gz_line&LineMask] <= gz_drop;
      if (gz_drop) begin
        drop_count_q[gz_line&LineMask] <= drop_sum[DropsWidth] ? '1 : drop_sum[DropsWidth-1:0];
      end
    end
  end

  // The line card leaves the second sample slot empty
  if (SAMPLES_PER_BEAT < SamplesPerBeatMax) begin : g_spare_slot
    logic unused_spare_slot;
    assign unused_spare_slot = ^{teq_buf_beat.tag[SamplesPerBeatMax-1:SAMPLES_PER_BEAT],
                                 teq_buf_beat.sample[SamplesPerBeatMax-1:SAMPLES_PER_BEAT]};
  end

  gmb_trk_goertzel #(
      .NUM_LINES       (NUM_LINES),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_goertzel (
      .clk      (clk),
      .rst_n    (rst_n),
      .gz_valid (gz_valid),
      .gz_entry (gz_entry),
      .gz_ready (gz_ready),
      .coef_cos (coef_cos),
      .coef_sin (coef_sin),
      .bin_valid(bin_valid),
      .bin_line (bin_line),
      .bin_pilot(bin_pilot),
      .bin_imag (bin_imag),
      .bin_value(bin_value)
  );

  gmb_trk_watch #(
      .NUM_LINES       (NUM_LINES),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_watch (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_valid        (teq_buf_valid),
      .beat_dropped      (gz_drop),
      .beat_tag          (teq_buf_beat.tag[SAMPLES_PER_BEAT-1:0]),
      .loop_active       (loop_active),
      .loop_slip_pending (loop_slip_pending),
      .loop_stuff_pending(loop_stuff_pending),
      .pilot_write       (pilot_write),
      .coef              (coef),
      .coef_log2n        (coef_log2n),
      .coef_busy         (coef_busy),
      .end_valid         (watch_end_valid),
      .end_record        (watch_end_record),
      .start_valid       (start_valid),
      .start_line        (start_line),
      .start_seq         (start_seq),
      .start_move        (start_move),
      .start_clear       (start_clear),
      .start_refused     (start_refused),
      .line_armed        (line_armed)
  );

  // Symbol records and bins pair up in order, and restart records pass alone
  gmb_fifo #(
      .WIDTH($bits(trk_sym_end_t)),
      .DEPTH(RecordDepth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (watch_end_valid),
      .in_ready (record_ready),
      .in_data  (watch_end_record),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record),
      .fill     (record_fill)
  );

  // The four bins of a symbol arrive in pilot order, real part first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_push_q <= 1'b0;
    end else begin
      bins_push_q <= bin_valid && bin_pilot && bin_imag;
    end
  end

  always_ff @(posedge clk) begin
    if (bin_valid) begin
      if (bin_imag) begin
        bins_build_q.im[bin_pilot] <= bin_value;
      end else begin
        bins_build_q.re[bin_pilot] <= bin_value;
      end
    end
  end

  gmb_fifo #(
      .WIDTH($bits(trk_bins_t)),
      .DEPTH(BinsDepth)
  ) u_bins (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (bins_push_q),
      .in_ready (bins_in_ready),
      .in_data  (bins_build_q),
      .out_valid(bins_valid),
      .out_ready(bins_pop),
      .out_data (sym_bins),
      .fill     (bins_fill)
  );

  gmb_trk_loop #(
      .NUM_LINES(NUM_LINES)
  ) u_loop (
      .clk                (clk),
      .rst_n              (rst_n),
      .loop_enable        (loop_enable),
      .loop_cfg           (loop_cfg),
      .coef               (coef),
      .pilot_write        (pilot_write),
      .line_armed         (line_armed),
      .start_valid        (start_valid),
      .start_line         (start_line),
      .start_seq          (start_seq),
      .start_move         (start_move),
      .start_clear        (start_clear),
      .start_refused      (start_refused),
      .end_valid          (record_valid),
      .end_record         (record),
      .bins_valid         (bins_valid),
      .sym_bins           (sym_bins),
      .end_ready          (record_pop),
      .bins_ready         (bins_pop),
      .loop_active        (loop_active),
      .loop_running       (loop_running),
      .loop_slip_pending  (loop_slip_pending),
      .loop_stuff_pending (loop_stuff_pending),
      .loop_stat          (loop_stat),
      .trk_ctl_slip       (trk_ctl_slip),
      .trk_ctl_stuff      (trk_ctl_stuff),
      .trk_ctl_slope      (trk_ctl_slope),
      .trk_ctl_vcxo_word  (trk_ctl_vcxo_word),
      .trk_ctl_vcxo_update(trk_ctl_vcxo_update),
      .trk_ctl_lock       (trk_ctl_lock),
      .trk_ctl_lock_seq   (trk_ctl_lock_seq),
      .trk_ctl_lock_lost  (trk_ctl_lock_lost)
  );

endmodule
