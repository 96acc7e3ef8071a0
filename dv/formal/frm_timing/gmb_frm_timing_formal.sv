// Proof harness for the framer timing stage

module gmb_frm_timing_formal
  import gmb_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    parameter  int unsigned LOG2N_MAX        = 3,
    parameter  int unsigned CE_MAX           = 3,
    parameter  int unsigned OFFSET_MAX       = 3,
    localparam int unsigned LineIndexWidth   = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1,
    localparam int unsigned CountWidth       = LOG2N_MAX + 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                             afe_tim_valid,
    input logic [        LineWidth-1:0]                     afe_tim_line,
    input logic [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] afe_tim_sample,

    input gmb_line_cfg_t [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t [NUM_LINES-1:0] ctl_line_cmd,

    input logic teq_tim_ready
);

  logic                            tim_afe_ready;
  logic                            tim_teq_valid;
  gmb_in_beat_t                    tim_teq_beat;
  gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status;
  gmb_frm_event_t  [NUM_LINES-1:0] tim_ctl_event;

  gmb_frm_timing #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_timing (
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

  // Small frames
  // The timing stage treats every size alike, so symbols of 2 to 2^LOG2N_MAX
  // samples behind a short extension and offset keep the proof small.
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_config
    always_comb begin
      assume (ctl_line_cfg[l].log2n >= Log2nWidth'(1));
      assume (ctl_line_cfg[l].log2n <= Log2nWidth'(LOG2N_MAX));
      assume (ctl_line_cfg[l].ce <= CeWidth'(CE_MAX));
      assume (ctl_line_cmd[l].offset <= OffsetWidth'(OFFSET_MAX));
    end
  end

  // Input beat a cycle back
  logic                                            head_enabled;
  logic                                            forward_q;
  logic [       LineWidth-1:0]                     forward_line_q;
  logic [SAMPLES_PER_BEAT-1:0][AfeSampleWidth-1:0] forward_sample_q;
  logic [  LineIndexWidth-1:0]                     beat_index;

  always_comb begin
    head_enabled = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (32'(afe_tim_line) == l) begin
        head_enabled = ctl_line_cfg[l].enable;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= afe_tim_valid && tim_afe_ready && head_enabled;
    end
  end

  always_ff @(posedge clk) begin
    forward_line_q   <= afe_tim_line;
    forward_sample_q <= afe_tim_sample[SAMPLES_PER_BEAT-1:0];
  end

  assign beat_index = (NUM_LINES > 1) ? forward_line_q[LineIndexWidth-1:0] : '0;

  // Every beat of an enabled line comes out once, a cycle later, with its
  // own samples, and beats of other lines are popped unseen
  a_one_beat_per_pop :
  assert property (@(posedge clk) !rst_n || tim_teq_valid == forward_q);

  a_beat_samples :
  assert property (@(posedge clk) !rst_n || !tim_teq_valid ||
      (tim_teq_beat.sample[SAMPLES_PER_BEAT-1:0] == forward_sample_q &&
       tim_teq_beat.tag[0].line == forward_line_q));

  a_drop_disabled :
  assert property (@(posedge clk) !rst_n || !afe_tim_valid || head_enabled || tim_afe_ready);

  // Pending requests
  // A beat's tag shows a cycle late what the stage's request flops held when
  // the beat went in, so we rebuild those flops from the commands of the
  // previous cycle and the events of the beat that just came out.
  typedef struct packed {
    logic                   slip;
    logic                   stuff;
    logic                   offset;
    logic                   bank;
    logic [OffsetWidth-1:0] offset_value;
  } request_t;

  request_t      [NUM_LINES-1:0] request_q;
  request_t      [NUM_LINES-1:0] request_now;
  gmb_line_cmd_t [NUM_LINES-1:0] cmd_q;
  gmb_line_cfg_t [NUM_LINES-1:0] cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      cmd_q     <= '0;
    end else begin
      request_q <= request_now;
      cmd_q     <= ctl_line_cmd;
    end
  end

  always_ff @(posedge clk) begin
    cfg_q <= ctl_line_cfg;
  end

  // What the output says about each line
  typedef struct packed {
    logic                  seen;
    logic                  restart;
    logic                  closed;
    logic [PosWidth-1:0]   pos;
    logic [PosWidth-1:0]   discard;
    logic [CountWidth-1:0] kept_count;
    logic [Log2nWidth-1:0] log2n;
    logic [CeWidth-1:0]    ce;
    logic                  bank;
  } line_view_t;

  line_view_t [NUM_LINES-1:0] view_q;
  line_view_t [NUM_LINES-1:0] view_next;

  logic                       error_start;
  logic                       error_position;
  logic                       error_held;
  logic                       error_events;
  logic                       error_keep;
  logic                       error_count;

  always_comb begin
    line_view_t                       view;
    gmb_sample_tag_t                  tag;
    request_t                         request;
    logic                             applied_slip;
    logic                             applied_stuff;
    logic                             applied_offset;
    logic                             applied_bank;
    logic                             frame_change;
    logic            [  PosWidth-1:0] base;
    logic            [CountWidth-1:0] size;

    view_next      = view_q;
    request_now    = request_q;
    error_start    = 1'b0;
    error_position = 1'b0;
    error_held     = 1'b0;
    error_events   = 1'b0;
    error_keep     = 1'b0;
    error_count    = 1'b0;
    view           = '0;
    tag            = '0;
    request        = '0;
    applied_slip   = 1'b0;
    applied_stuff  = 1'b0;
    applied_offset = 1'b0;
    applied_bank   = 1'b0;
    frame_change   = 1'b0;
    base           = '0;
    size           = '0;

    for (int l = 0; l < NUM_LINES; l++) begin
      view    = view_q[l];
      request = request_q[l];

      if (tim_teq_valid && 32'(beat_index) == l) begin
        for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
          tag = tim_teq_beat.tag[s];

          // Periods follow each other without a gap or a cut
          if (s == 0 && cmd_q[l].soft_reset) begin
            view.restart = 1'b1;
          end
          if (tag.period_start != (!view.seen || view.restart || view.closed)) begin
            error_start = 1'b1;
          end

          if (tag.period_start) begin
            applied_offset = request.offset && !cmd_q[l].soft_reset;
            applied_slip = request.slip && !cmd_q[l].soft_reset;
            applied_stuff = request.stuff && !cmd_q[l].soft_reset && !applied_slip;
            applied_bank = request.bank && !cmd_q[l].soft_reset;
            frame_change = (cfg_q[l].log2n != view.log2n) || (cfg_q[l].ce != view.ce);

            base = PosWidth'(cfg_q[l].ce) +
                (applied_offset ? PosWidth'(request.offset_value) : PosWidth'(0));
            if (applied_slip) begin
              view.discard = base + 1'b1;
            end else if (applied_stuff && base != '0) begin
              view.discard = base - 1'b1;
            end else begin
              view.discard = base;
            end

            if (tag.ev_offset != applied_offset || tag.ev_slip != applied_slip ||
                tag.ev_stuff != (applied_stuff && base != '0) ||
                tag.ev_stuff_refused != (applied_stuff && base == '0) ||
                tag.ev_bank != applied_bank || tag.ev_frame != frame_change) begin
              error_events = 1'b1;
            end
            if (tag.pos != '0 || tag.log2n != cfg_q[l].log2n) begin
              error_position = 1'b1;
            end
            if (tag.bank != (view.bank ^ applied_bank)) begin
              error_held = 1'b1;
            end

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

            view.kept_count = '0;
            view.log2n      = tag.log2n;
            view.ce         = cfg_q[l].ce;
          end else begin
            if (tag.pos != view.pos + 1'b1) begin
              error_position = 1'b1;
            end
            if (tag.bank != view.bank || tag.log2n != view.log2n) begin
              error_held = 1'b1;
            end
          end

          // Kept samples: exactly N of them, from the discard length on
          size = CountWidth'(1) << view.log2n;
          if (tag.keep) begin
            view.kept_count = view.kept_count + 1'b1;
          end
          if (tag.keep != (tag.pos >= view.discard) ||
              tag.first_kept != (tag.pos == view.discard)) begin
            error_keep = 1'b1;
          end
          if (view.kept_count > size ||
              tag.last_kept != (tag.keep && view.kept_count == size)) begin
            error_count = 1'b1;
          end

          view.seen    = 1'b1;
          view.restart = 1'b0;
          view.closed  = tag.last_kept;
          view.pos     = tag.pos;
          view.bank    = tag.bank;
        end
      end

      // Soft reset clears the requests and restarts the period at the next
      // beat. A disabled line restarts too but keeps its requests.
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
      if ((cmd_q[l].soft_reset && !(tim_teq_valid && 32'(beat_index) == l)) || !cfg_q[l].enable) begin
        view.restart = 1'b1;
      end

      view_next[l]   = view;
      request_now[l] = request;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        view_q[l]       <= '0;
        view_q[l].log2n <= Log2nWidth'(LOG2N_MAX);
      end
    end else begin
      view_q <= view_next;
    end
  end

  // Period framing
  a_period_starts :
  assert property (@(posedge clk) !rst_n || !error_start);

  a_position_steps :
  assert property (@(posedge clk) !rst_n || !error_position);

  a_bank_and_size_held :
  assert property (@(posedge clk) !rst_n || !error_held);

  a_requests_applied :
  assert property (@(posedge clk) !rst_n || !error_events);

  a_keep_from_discard :
  assert property (@(posedge clk) !rst_n || !error_keep);

  a_kept_exactly_n :
  assert property (@(posedge clk) !rst_n || !error_count);

  // Stage state against the output
  // These tie the stage's line state and requests to what its last beat
  // showed, which makes the proof inductive.
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_state
    line_view_t                view;
    logic       [PosWidth-1:0] last_pos;

    assign view     = view_next[l];
    assign last_pos = view.discard + (PosWidth'(1) << view.log2n) - 1'b1;

    a_state_position :
    assert property (@(posedge clk) !rst_n || !view.seen || (
        u_timing.line_state_q[l].pos == view.pos + 1'b1 &&
        u_timing.line_state_q[l].discard == view.discard &&
        u_timing.line_state_q[l].last_pos == last_pos &&
        u_timing.line_state_q[l].log2n == view.log2n &&
        u_timing.line_state_q[l].ce == view.ce &&
        u_timing.line_state_q[l].bank == view.bank));

    a_state_unseen :
    assert property (@(posedge clk) !rst_n || view.seen || (
        u_timing.line_state_q[l].start_due &&
        u_timing.line_state_q[l].log2n == view.log2n &&
        u_timing.line_state_q[l].ce == view.ce &&
        u_timing.line_state_q[l].bank == view.bank));

    a_state_start_due :
    assert property (@(posedge clk) !rst_n ||
        u_timing.line_state_q[l].start_due == (!view.seen || view.closed || view.restart));

    a_state_count :
    assert property (@(posedge clk) !rst_n || !view.seen || view.restart || (
        view.pos <= last_pos && view.log2n >= Log2nWidth'(1) &&
        view.log2n <= Log2nWidth'(LOG2N_MAX) &&
        view.kept_count == ((view.pos >= view.discard) ?
            CountWidth'(view.pos - view.discard + 1'b1) : CountWidth'(0)) &&
        view.closed == (view.pos == last_pos)));

    a_state_ranges :
    assert property (@(posedge clk) !rst_n || (
        cfg_q[l].log2n >= Log2nWidth'(1) && cfg_q[l].log2n <= Log2nWidth'(LOG2N_MAX) &&
        cfg_q[l].ce <= CeWidth'(CE_MAX) && cmd_q[l].offset <= OffsetWidth'(OFFSET_MAX) &&
        request_q[l].offset_value <= OffsetWidth'(OFFSET_MAX) &&
        view.discard <= PosWidth'(CE_MAX + OFFSET_MAX + 1) &&
        view.ce <= CeWidth'(CE_MAX) && view.log2n >= Log2nWidth'(1) &&
        view.log2n <= Log2nWidth'(LOG2N_MAX)));

    a_state_requests :
    assert property (@(posedge clk) !rst_n ||
        u_timing.line_pending_q[l] == {request_now[l].slip, request_now[l].stuff,
                                       request_now[l].offset, request_now[l].offset_value,
                                       request_now[l].bank});
  end

  // Bank reported to control
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_status
    a_active_bank :
    assert property (@(posedge clk) !rst_n || !view_next[l].seen ||
        tim_ctl_status[l].active_bank == view_next[l].bank);
  end

endmodule
