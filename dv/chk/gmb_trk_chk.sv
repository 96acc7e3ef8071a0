// Pilot tracker checkers: Goertzel bounds, then requests, slopes and records

module gmb_trk_gz_chk
  import gmb_trk_pkg::*;
#(
    parameter int unsigned RESULT_WIDTH = StateWidth + 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           gz_valid,
    input logic                           gz_ready,
    input logic                           result_valid,
    input logic                           result_is_step,
    input logic signed [RESULT_WIDTH-1:0] result
);

  // The state bound is 2^47.7, so a step result must stay within 2^48
  localparam logic signed [RESULT_WIDTH-1:0] StateLimit = RESULT_WIDTH'(1) <<< 48;
  localparam logic signed [RESULT_WIDTH-1:0] BinLimit = RESULT_WIDTH'(1) <<< (BinWidth - 1);

  queue_full_seen :
  cover property (@(posedge clk) disable iff (!rst_n) gz_valid && !gz_ready);

  state_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_is_step |-> (result < StateLimit) && (result > -StateLimit))
  else $error("Goertzel state %0d beyond its bound", result);

  bin_within_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_is_step |-> (result < BinLimit) && (result >= -BinLimit))
  else $error("Goertzel bin %0d does not fit %0d bits", result, BinWidth);

  steps_seen :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result_is_step);

endmodule

module gmb_trk_chk
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    parameter  int unsigned FILL_WIDTH       = 4,
    parameter  int unsigned BINS_FILL_WIDTH  = 3,
    localparam int unsigned LineIndexWidth   = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   beat_valid,
    input gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0]                 beat_tag,
    input logic                                                   beat_dropped,
    input logic            [       NUM_LINES-1:0][DropsWidth-1:0] drop_count,
    input logic            [       NUM_LINES-1:0]                 loop_active,
    input logic            [       NUM_LINES-1:0]                 loop_running,
    input logic            [       NUM_LINES-1:0]                 loop_slip_pending,
    input logic            [       NUM_LINES-1:0]                 loop_stuff_pending,
    input trk_line_stat_t  [       NUM_LINES-1:0]                 loop_stat,
    input logic            [       NUM_LINES-1:0]                 trk_ctl_slip,
    input logic            [       NUM_LINES-1:0]                 trk_ctl_stuff,
    input logic            [       NUM_LINES-1:0][SlopeWidth-1:0] trk_ctl_slope,
    input logic            [       NUM_LINES-1:0]                 trk_ctl_vcxo_update,
    input logic            [       NUM_LINES-1:0]                 trk_ctl_lock,
    input logic            [       NUM_LINES-1:0]                 trk_ctl_lock_lost,
    input logic                                                   record_push,
    input logic                                                   record_ready,
    input logic                                                   record_pop,
    input trk_sym_end_t                                           record,
    input trk_sym_end_t                                           record_in,
    input logic                                                   bins_push,
    input logic                                                   bins_ready,
    input logic            [      FILL_WIDTH-1:0]                 record_fill,
    input logic            [ BINS_FILL_WIDTH-1:0]                 bins_fill
);

  localparam logic signed [SlopeWidth-1:0] SlopeLimit = SlopeWidth'(1) <<< 30;
  localparam logic signed [TimingWidth-1:0] TimingLimit = TimingWidth'(1) <<< TimingLimitLog2;
  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);

  logic [NUM_LINES-1:0] lost_q;
  logic [NUM_LINES-1:0] lost_next;
  logic [LineIndexWidth-1:0] beat_line;
  logic beat_last;
  logic beat_symbol_lost;
  logic [NUM_LINES-1:0] drop_line;

  // Our own view of which symbols lost a sample at the Goertzel queue
  assign beat_line = LineIndexWidth'(beat_tag[0].line) & LineMask;

  always_comb begin
    logic lost;
    lost_next        = lost_q;
    lost             = lost_q[beat_line];
    beat_last        = 1'b0;
    beat_symbol_lost = 1'b0;
    for (int j = 0; j < SAMPLES_PER_BEAT; j++) begin
      if (beat_tag[j].keep) begin
        if (beat_tag[j].first_kept) begin
          lost = 1'b0;
        end
        if (beat_dropped) begin
          lost = 1'b1;
        end
        if (beat_tag[j].last_kept) begin
          beat_last        = 1'b1;
          beat_symbol_lost = lost;
        end
      end
    end
    if (beat_valid) begin
      lost_next[beat_line] = lost;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_next;
    end
  end

  always_comb begin
    drop_line = '0;
    if (beat_valid && beat_dropped) begin
      drop_line[beat_line] = 1'b1;
    end
  end

  // A symbol that lost a sample is never measured, and one that lost its last
  // sample has no bins and so no record. We judge the record being pushed, as
  // the queue head is an older symbol.
  dropped_symbol_not_measured :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_last && beat_symbol_lost |=>
      !(record_push && record_in.ended && record_in.measured))
  else $error("a symbol with a dropped sample was measured");

  dropped_last_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_last && beat_dropped |=> !(record_push && record_in.ended))
  else $error("a symbol whose last sample was dropped sent a record");

  drop_needs_kept_sample :
  assert property (@(posedge clk) disable iff (!rst_n) beat_dropped |-> beat_valid &&
      ((beat_tag[0].keep) || (beat_tag[SAMPLES_PER_BEAT-1].keep)))
  else $error("a beat without kept samples was dropped");

  dropped_symbol_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_last && beat_symbol_lost && !beat_dropped);

  // Records and bins pair up in order, so bins never run ahead
  record_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_ready)
  else $error("symbol record dropped");

  bins_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) bins_push |-> bins_ready)
  else $error("symbol bins dropped");

  bins_behind_records :
  assert property (@(posedge clk) disable iff (!rst_n) FILL_WIDTH'(bins_fill) <= record_fill)
  else $error("bins of a symbol arrived before its record");

  // Restarts from the tags, alone and behind a measured symbol
  restart_alone_seen :
  cover property (@(posedge clk) disable iff (!rst_n) record_pop && !record.ended && record.restart);

  restart_after_update_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_pop && record.ended && record.measured && record.restart);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line

    // One request at a time, and only while none is pending
    request_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(trk_ctl_slip[line] && trk_ctl_stuff[line]))
    else $error("line %0d: slip and stuff requested together", line);

    // The pulse and the pending flag rise on the same edge
    request_only_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ctl_slip[line] || trk_ctl_stuff[line] |->
        !$past(
        loop_slip_pending[line]
    ) && !$past(
        loop_stuff_pending[line]
    ))
    else $error("line %0d: request while another is pending", line);

    slip_then_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ctl_slip[line] |-> loop_slip_pending[line])
    else $error("line %0d: slip request not held pending", line);

    stuff_then_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ctl_stuff[line] |-> loop_stuff_pending[line])
    else $error("line %0d: stuff request not held pending", line);

    pending_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(loop_slip_pending[line] && loop_stuff_pending[line]))
    else $error("line %0d: slip and stuff pending together", line);

    idle_forgets_requests :
    assert property (@(posedge clk) disable iff (!rst_n)
        !loop_active[line] |-> !loop_slip_pending[line] && !loop_stuff_pending[line])
    else $error("line %0d: request pending while the loop is idle", line);

    // Requests and lock events leave with a word update
    events_with_update :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ctl_slip[line] || trk_ctl_stuff[line] || trk_ctl_lock[line] ||
        trk_ctl_lock_lost[line] |-> trk_ctl_vcxo_update[line])
    else $error("line %0d: loop event without a word update", line);

    lock_events_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(trk_ctl_lock[line] && trk_ctl_lock_lost[line]))
    else $error("line %0d: lock gained and lost together", line);

    // Slope and timing stay in their ranges, and the slope is zero without a reference
    slope_zero_without_loop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !loop_running[line] |-> ##2 trk_ctl_slope[line] == '0)
    else $error("line %0d: slope %0d while the loop waits", line, $signed(trk_ctl_slope[line]));

    slope_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ($signed(
        trk_ctl_slope[line]
    ) <= SlopeLimit) && ($signed(
        trk_ctl_slope[line]
    ) >= -SlopeLimit))
    else $error("line %0d: slope %0d beyond 2^30", line, $signed(trk_ctl_slope[line]));

    timing_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (loop_stat[line].timing <= TimingLimit) && (loop_stat[line].timing >= -TimingLimit))
    else $error("line %0d: timing %0d beyond 2^27", line, loop_stat[line].timing);

    // Every dropped beat is counted until the count saturates
    drops_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_line[line] |=> (drop_count[line] > $past(
        drop_count[line]
    )) || (drop_count[line] == '1))
    else $error("line %0d: dropped samples not counted", line);

    drops_only_grow :
    assert property (@(posedge clk) disable iff (!rst_n) !drop_line[line] |=> $stable(
        drop_count[line]
    ))
    else $error("line %0d: drop count changed without a drop", line);

    slip_seen :
    cover property (@(posedge clk) disable iff (!rst_n) trk_ctl_slip[line]);

    stuff_seen :
    cover property (@(posedge clk) disable iff (!rst_n) trk_ctl_stuff[line]);

    lock_seen :
    cover property (@(posedge clk) disable iff (!rst_n) trk_ctl_lock[line]);

    lock_lost_seen :
    cover property (@(posedge clk) disable iff (!rst_n) trk_ctl_lock_lost[line]);

  end

endmodule

bind gmb_trk_goertzel gmb_trk_gz_chk #(
    .RESULT_WIDTH(ResultWidth)
) u_trk_gz_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gz_valid      (gz_valid),
    .gz_ready      (gz_ready),
    .result_valid  (back_tag_s4.valid),
    .result_is_step(back_tag_s4.op == GzOpStep),
    .result        (back_result)
);

bind gmb_trk gmb_trk_chk #(
    .NUM_LINES       (NUM_LINES),
    .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
    .FILL_WIDTH      (RecordFillWidth),
    .BINS_FILL_WIDTH (BinsFillWidth)
) u_trk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .beat_valid         (teq_buf_valid),
    .beat_tag           (teq_buf_beat.tag[SAMPLES_PER_BEAT-1:0]),
    .beat_dropped       (gz_drop),
    .drop_count         (drop_count_q),
    .loop_active        (loop_active),
    .loop_running       (loop_running),
    .loop_slip_pending  (loop_slip_pending),
    .loop_stuff_pending (loop_stuff_pending),
    .loop_stat          (loop_stat),
    .trk_ctl_slip       (trk_ctl_slip),
    .trk_ctl_stuff      (trk_ctl_stuff),
    .trk_ctl_slope      (trk_ctl_slope),
    .trk_ctl_vcxo_update(trk_ctl_vcxo_update),
    .trk_ctl_lock       (trk_ctl_lock),
    .trk_ctl_lock_lost  (trk_ctl_lock_lost),
    .record_push        (watch_end_valid),
    .record_ready       (record_ready),
    .record_pop         (record_pop),
    .record             (record),
    .record_in          (watch_end_record),
    .bins_push          (bins_push_q),
    .bins_ready         (bins_in_ready),
    .record_fill        (record_fill),
    .bins_fill          (bins_fill)
);

// Slip and stuff requests of the loop
module gmb_trk_request_chk #(
    parameter int unsigned NUM_LINES = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LINES-1:0] stuff_held_q,
    input logic [NUM_LINES-1:0] trk_ctl_stuff
);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line

    // No stuff while a refused one holds the line off
    stuff_not_held :
    assert property (@(posedge clk) disable iff (!rst_n) trk_ctl_stuff[line] |-> !$past(
        stuff_held_q[line]
    ))
    else $error("line %0d: stuff requested while held after a refusal", line);

    stuff_hold_seen :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(stuff_held_q[line]));
  end

endmodule

bind gmb_trk_request gmb_trk_request_chk #(
    .NUM_LINES(NUM_LINES)
) u_request_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .stuff_held_q (stuff_held_q),
    .trk_ctl_stuff(trk_ctl_stuff)
);

// Arming of the loop at a start or a pilot write
module gmb_trk_watch_chk #(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned LINE_INDEX_WIDTH = 1,
    parameter int unsigned ARM_WIDTH = 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            beat_valid,
    input gmb_pkg::gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0] beat_tag,
    input logic                     [LINE_INDEX_WIDTH-1:0] beat_line,
    input logic                                            open_next,
    input logic                     [       ARM_WIDTH-1:0] arm_next,
    input logic                     [       NUM_LINES-1:0] coef_busy,
    input logic                     [       NUM_LINES-1:0] line_armed
);

  logic first_kept;

  always_comb begin
    first_kept = 1'b0;
    for (int j = 0; j < SAMPLES_PER_BEAT; j++) first_kept |= beat_tag[j].first_kept;
  end

  // A symbol opens only once the line is disarmed and its jobs have ended
  symbol_opens_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && first_kept && open_next |->
      (arm_next == '0) && !coef_busy[beat_line])
  else $error("line %0d: symbol opened while armed or with a coefficient job running", beat_line);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    disarmed_seen :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(line_armed[line]));
  end

endmodule

bind gmb_trk_watch gmb_trk_watch_chk #(
    .NUM_LINES       (NUM_LINES),
    .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT),
    .LINE_INDEX_WIDTH(LineIndexWidth),
    .ARM_WIDTH       (ArmWidth)
) u_watch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .beat_valid(beat_valid),
    .beat_tag  (beat_tag),
    .beat_line (beat_line),
    .open_next (open_next.open),
    .arm_next  (arm_next),
    .coef_busy (coef_busy),
    .line_armed(line_armed)
);
