// Checker for gmb_frm_timing

module gmb_frm_timing_chk
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                             afe_tim_valid,
    input logic                                             tim_afe_ready,
    input logic [        LineWidth-1:0]                     afe_tim_line,
    input logic [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] afe_tim_sample,

    input gmb_line_cfg_t [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t [NUM_LINES-1:0] ctl_line_cmd,

    input logic         tim_teq_valid,
    input logic         teq_tim_ready,
    input gmb_in_beat_t tim_teq_beat,

    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,
    input gmb_frm_event_t  [NUM_LINES-1:0] tim_ctl_event
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;
  localparam int unsigned CountWidth = PosWidth + 1;

  typedef struct packed {
    logic slip;
    logic stuff;
    logic stuff_refused;
    logic offset;
    logic bank;
    logic frame;
  } tag_events_t;

  // What the last tagged sample of a line looked like
  typedef struct packed {
    logic                  seen;
    logic                  restart;
    logic                  last;
    logic                  kept;
    logic [PosWidth-1:0]   pos;
    logic                  bank;
    tag_events_t           events;
    logic [SeqWidth-1:0]   seq;
    logic [GenWidth-1:0]   gen;
    logic [EpochWidth-1:0] epoch;
    logic [Log2nWidth-1:0] log2n;
    logic [CountWidth-1:0] kept_count;
    logic [1:0]            first_count;
  } line_track_t;

  line_track_t    [     NUM_LINES-1:0] track_q;
  line_track_t    [     NUM_LINES-1:0] track_next;
  logic           [     NUM_LINES-1:0] enable_q;

  logic           [LineIndexWidth-1:0] beat_index;
  logic                                beat_line_present;
  logic                                error_line_mix;
  logic                                error_start;
  logic                                error_position;
  logic                                error_held;
  logic                                error_sequence;
  logic                                error_epoch;
  logic                                error_keep;
  logic                                error_first;
  logic                                error_last;
  logic                                error_count;
  logic                                error_timing_events;
  gmb_frm_event_t [     NUM_LINES-1:0] event_expected;

  assign beat_index        = tim_teq_beat.tag[0].line[LineIndexWidth-1:0];
  assign beat_line_present = (32'(tim_teq_beat.tag[0].line) < NUM_LINES);

  // Tag rules, sample by sample
  always_comb begin
    line_track_t                      track;
    gmb_sample_tag_t                  tag;
    logic                             expect_start;
    tag_events_t                      tag_events;
    logic            [CountWidth-1:0] period_size;

    track               = '0;
    tag                 = '0;
    expect_start        = 1'b0;
    tag_events          = '0;
    period_size         = '0;
    track_next          = track_q;
    error_line_mix      = 1'b0;
    error_start         = 1'b0;
    error_position      = 1'b0;
    error_held          = 1'b0;
    error_sequence      = 1'b0;
    error_epoch         = 1'b0;
    error_keep          = 1'b0;
    error_first         = 1'b0;
    error_last          = 1'b0;
    error_count         = 1'b0;
    error_timing_events = 1'b0;
    event_expected      = '0;

    if (tim_teq_valid && beat_line_present) begin
      track = track_q[beat_index];
      for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
        tag = tim_teq_beat.tag[s];
        tag_events = {
          tag.ev_slip, tag.ev_stuff, tag.ev_stuff_refused, tag.ev_offset, tag.ev_bank, tag.ev_frame
        };
        expect_start = !track.seen || track.restart || track.last;

        if (tag.line != tim_teq_beat.tag[0].line) begin
          error_line_mix = 1'b1;
        end
        if (tag.period_start != expect_start) begin
          error_start = 1'b1;
        end
        if (32'(tag.ev_slip) + 32'(tag.ev_stuff) + 32'(tag.ev_stuff_refused) > 1) begin
          error_timing_events = 1'b1;
        end

        if (tag.period_start) begin
          if (tag.pos != '0) begin
            error_position = 1'b1;
          end
          if (tag.seq != (track.seen ? track.seq + 1'b1 : '0)) begin
            error_sequence = 1'b1;
          end
          if (tag.epoch != (track.seen ? track.epoch : '0) +
                           EpochWidth'(tag.ev_offset || tag.ev_bank)) begin
            error_epoch = 1'b1;
          end
          if (track.seen && !track.restart && (tag.gen != track.gen)) begin
            error_held = 1'b1;
          end
          if (tag.bank != (track.bank ^ tag.ev_bank)) begin
            error_held = 1'b1;
          end
          event_expected[beat_index].stuff_refused = tag.ev_stuff_refused;
          event_expected[beat_index].bank_switched = tag.ev_bank;
          event_expected[beat_index].offset_applied = tag.ev_offset;
          event_expected[beat_index].frame_applied = tag.ev_frame;
          track.kept_count = '0;
          track.first_count = '0;
        end else begin
          if (tag.pos != track.pos + 1'b1) begin
            error_position = 1'b1;
          end
          if ((tag.bank != track.bank) || (tag_events != track.events) ||
              (tag.seq != track.seq) || (tag.gen != track.gen) ||
              (tag.epoch != track.epoch) || (tag.log2n != track.log2n)) begin
            error_held = 1'b1;
          end
          if (track.kept && !tag.keep) begin
            error_keep = 1'b1;
          end
        end

        // Kept samples of the period
        if (tag.first_kept != (tag.keep && (tag.period_start || !track.kept))) begin
          error_first = 1'b1;
        end
        period_size = CountWidth'(1) << tag.log2n;
        if (tag.keep) begin
          track.kept_count = track.kept_count + 1'b1;
        end
        if (tag.first_kept) begin
          track.first_count = track.first_count + 1'b1;
        end
        if (track.kept_count > period_size) begin
          error_count = 1'b1;
        end
        if (tag.last_kept && (!tag.keep || (track.kept_count != period_size) ||
                              (track.first_count != 2'd1))) begin
          error_last = 1'b1;
        end

        track.seen    = 1'b1;
        track.restart = 1'b0;
        track.last    = tag.last_kept;
        track.kept    = tag.keep;
        track.pos     = tag.pos;
        track.bank    = tag.bank;
        track.events  = tag_events;
        track.seq     = tag.seq;
        track.gen     = tag.gen;
        track.epoch   = tag.epoch;
        track.log2n   = tag.log2n;
      end
      track_next[beat_index] = track;
    end

    // A disabled or soft-reset line starts over at its next sample
    for (int l = 0; l < NUM_LINES; l++) begin
      if (ctl_line_cmd[l].soft_reset || !ctl_line_cfg[l].enable) begin
        track_next[l].restart = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q  <= '0;
      enable_q <= '0;
    end else begin
      track_q <= track_next;
      for (int l = 0; l < NUM_LINES; l++) begin
        enable_q[l] <= ctl_line_cfg[l].enable;
      end
    end
  end

  // Requests and discard length
  // A beat's tag shows a cycle late what the request flops held when the
  // beat went in, so the model takes the commands of the previous cycle and
  // the events that the beat reports.
  typedef struct packed {
    logic                   slip;
    logic                   stuff;
    logic                   offset;
    logic                   bank;
    logic [OffsetWidth-1:0] offset_value;
  } request_t;

  request_t      [        NUM_LINES-1:0]                     request_q;
  request_t      [        NUM_LINES-1:0]                     request_now;
  gmb_line_cmd_t [        NUM_LINES-1:0]                     cmd_q;
  gmb_line_cfg_t [        NUM_LINES-1:0]                     cfg_q;
  logic          [        NUM_LINES-1:0][      PosWidth-1:0] discard_q;
  logic          [        NUM_LINES-1:0][      PosWidth-1:0] discard_next;
  logic          [        NUM_LINES-1:0][    Log2nWidth-1:0] frame_log2n_q;
  logic          [        NUM_LINES-1:0][    Log2nWidth-1:0] frame_log2n_next;
  logic          [        NUM_LINES-1:0][       CeWidth-1:0] frame_ce_q;
  logic          [        NUM_LINES-1:0][       CeWidth-1:0] frame_ce_next;
  logic                                                      forward_q;
  logic          [        LineWidth-1:0]                     forward_line_q;
  logic          [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] forward_sample_q;
  logic                                                      head_enabled;
  logic                                                      error_requests;
  logic                                                      error_discard;

  always_comb begin
    head_enabled = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (32'(afe_tim_line) == l) begin
        head_enabled = ctl_line_cfg[l].enable;
      end
    end
  end

  always_comb begin
    request_t                       request;
    gmb_sample_tag_t                sample_tag;
    logic                           applied_slip;
    logic                           applied_stuff;
    logic                           applied_offset;
    logic                           applied_bank;
    logic            [PosWidth-1:0] base;

    request_now      = request_q;
    discard_next     = discard_q;
    frame_log2n_next = frame_log2n_q;
    frame_ce_next    = frame_ce_q;
    error_requests   = 1'b0;
    error_discard    = 1'b0;
    request          = '0;
    sample_tag       = '0;
    applied_slip     = 1'b0;
    applied_stuff    = 1'b0;
    applied_offset   = 1'b0;
    applied_bank     = 1'b0;
    base             = '0;

    for (int l = 0; l < NUM_LINES; l++) begin
      request = request_q[l];
      if (tim_teq_valid && beat_line_present && 32'(beat_index) == l) begin
        for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
          sample_tag = tim_teq_beat.tag[s];
          if (sample_tag.period_start) begin
            applied_offset = request.offset && !cmd_q[l].soft_reset;
            applied_slip = request.slip && !cmd_q[l].soft_reset;
            applied_stuff = request.stuff && !cmd_q[l].soft_reset && !applied_slip;
            applied_bank = request.bank && !cmd_q[l].soft_reset;
            base = PosWidth'(cfg_q[l].ce) +
                (applied_offset ? PosWidth'(request.offset_value) : PosWidth'(0));
            if (applied_slip) begin
              discard_next[l] = base + 1'b1;
            end else if (applied_stuff && base != '0) begin
              discard_next[l] = base - 1'b1;
            end else begin
              discard_next[l] = base;
            end
            if (sample_tag.ev_offset != applied_offset || sample_tag.ev_slip != applied_slip ||
                sample_tag.ev_stuff != (applied_stuff && base != '0) ||
                sample_tag.ev_stuff_refused != (applied_stuff && base == '0) ||
                sample_tag.ev_bank != applied_bank || sample_tag.log2n != cfg_q[l].log2n ||
                sample_tag.ev_frame != (cfg_q[l].log2n != frame_log2n_next[l] ||
                                        cfg_q[l].ce != frame_ce_next[l])) begin
              error_requests = 1'b1;
            end
            frame_log2n_next[l] = cfg_q[l].log2n;
            frame_ce_next[l]    = cfg_q[l].ce;
            if (applied_slip) begin
              request.slip = 1'b0;
            end
            if (applied_stuff) begin
              request.stuff = 1'b0;
            end
            if (applied_offset) begin
              request.offset = 1'b0;
            end
            if (applied_bank) begin
              request.bank = 1'b0;
            end
          end
          if (sample_tag.keep != (sample_tag.pos >= discard_next[l]) ||
              sample_tag.first_kept != (sample_tag.pos == discard_next[l])) begin
            error_discard = 1'b1;
          end
        end
      end

      if (cmd_q[l].soft_reset) begin
        request.slip   = 1'b0;
        request.stuff  = 1'b0;
        request.offset = 1'b0;
        request.bank   = 1'b0;
      end else begin
        request.slip  = request.slip || cmd_q[l].slip;
        request.stuff = request.stuff || cmd_q[l].stuff;
        request.bank  = request.bank || cmd_q[l].bank_switch;
        if (cmd_q[l].offset_load) begin
          request.offset       = 1'b1;
          request.offset_value = cmd_q[l].offset;
        end
      end
      request_now[l] = request;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q  <= '0;
      cmd_q      <= '0;
      forward_q  <= 1'b0;
      discard_q  <= '0;
      frame_ce_q <= '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        frame_log2n_q[l] <= Log2nWidth'(LOG2N_MAX);
      end
    end else begin
      request_q     <= request_now;
      cmd_q         <= ctl_line_cmd;
      forward_q     <= afe_tim_valid && tim_afe_ready && head_enabled;
      discard_q     <= discard_next;
      frame_log2n_q <= frame_log2n_next;
      frame_ce_q    <= frame_ce_next;
    end
  end

  always_ff @(posedge clk) begin
    cfg_q            <= ctl_line_cfg;
    forward_line_q   <= afe_tim_line;
    forward_sample_q <= afe_tim_sample;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Pacing
  a_ready_known :
  assert property (!$isunknown({teq_tim_ready, tim_afe_ready, tim_teq_valid}));

  a_forward_only_when_ready :
  assert property (tim_teq_valid |-> $past(teq_tim_ready && afe_tim_valid));

  a_beat_known :
  assert property (tim_teq_valid |-> !$isunknown(tim_teq_beat));

  a_beat_of_enabled_line :
  assert property (tim_teq_valid |-> beat_line_present && enable_q[beat_index]);

  // Each popped beat of an enabled line leaves once, with its own samples
  a_one_beat_per_pop :
  assert property (tim_teq_valid == forward_q);

  a_beat_samples :
  assert property (tim_teq_valid |->
      tim_teq_beat.sample[SAMPLES_PER_BEAT-1:0] == forward_sample_q[SAMPLES_PER_BEAT-1:0] &&
      tim_teq_beat.tag[0].line == forward_line_q);

  a_drop_disabled :
  assert property (afe_tim_valid && !head_enabled |-> tim_afe_ready);

  // Requests take effect at the next period start, once
  a_requests_applied :
  assert property (!error_requests);

  a_keep_from_discard :
  assert property (!error_discard);

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_requests
    a_requests_match :
    assert property (tim_ctl_status[l].slip_pending == request_now[l].slip &&
        tim_ctl_status[l].stuff_pending == request_now[l].stuff &&
        tim_ctl_status[l].offset_pending == request_now[l].offset &&
        tim_ctl_status[l].bank_pending == request_now[l].bank);
  end

  // Framer invariants
  a_tags_one_line :
  assert property (!error_line_mix);

  a_period_start_after_last :
  assert property (!error_start);

  a_position_steps :
  assert property (!error_position);

  a_period_values_held :
  assert property (!error_held);

  a_sequence_steps :
  assert property (!error_sequence);

  a_epoch_steps :
  assert property (!error_epoch);

  a_keep_until_period_end :
  assert property (!error_keep);

  a_first_kept_once :
  assert property (!error_first);

  a_last_kept_closes_n :
  assert property (!error_last);

  a_kept_at_most_n :
  assert property (!error_count);

  a_one_timing_event :
  assert property (!error_timing_events);

  // Events and status
  a_event_pulses :
  assert property (tim_ctl_event == event_expected);

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    a_status_follows_tags :
    assert property (tim_teq_valid && beat_index == LineIndexWidth'(l) |->
        tim_ctl_status[l].seq == tim_teq_beat.tag[SAMPLES_PER_BEAT-1].seq &&
        tim_ctl_status[l].epoch == tim_teq_beat.tag[SAMPLES_PER_BEAT-1].epoch &&
        tim_ctl_status[l].active_bank == tim_teq_beat.tag[SAMPLES_PER_BEAT-1].bank &&
        tim_ctl_status[l].log2n == tim_teq_beat.tag[SAMPLES_PER_BEAT-1].log2n);

    a_one_of_slip_and_stuff_pending :
    assert property (!(tim_ctl_status[l].slip_pending && tim_ctl_status[l].stuff_pending));

    c_bank_switch :
    cover property (tim_ctl_event[l].bank_switched);

    c_stuff_refused :
    cover property (tim_ctl_event[l].stuff_refused);
  end

  if (SAMPLES_PER_BEAT > 1) begin : g_split_beat
    c_period_start_in_second_sample :
    cover property (tim_teq_valid && tim_teq_beat.tag[1].period_start);
  end

  if (SAMPLES_PER_BEAT < SamplesPerBeatMax) begin : g_unused_slot
    a_unused_slot_zero :
    assert property (tim_teq_valid |->
        tim_teq_beat.tag[SamplesPerBeatMax-1:SAMPLES_PER_BEAT] == '0 &&
        tim_teq_beat.sample[SamplesPerBeatMax-1:SAMPLES_PER_BEAT] == '0);
  end

endmodule

bind gmb_frm_timing gmb_frm_timing_chk #(
    .NUM_LINES       (NUM_LINES),
    .LOG2N_MAX       (LOG2N_MAX),
    .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
) u_gmb_frm_timing_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .afe_tim_valid (afe_tim_valid),
    .tim_afe_ready (tim_afe_ready),
    .afe_tim_line  (afe_tim_line),
    .afe_tim_sample(afe_tim_sample),
    .ctl_line_cfg  (ctl_line_cfg),
    .ctl_line_cmd  (ctl_line_cmd),
    .tim_teq_valid (tim_teq_valid),
    .teq_tim_ready (teq_tim_ready),
    .tim_teq_beat  (tim_teq_beat),
    .tim_ctl_status(tim_ctl_status),
    .tim_ctl_event (tim_ctl_event)
);
