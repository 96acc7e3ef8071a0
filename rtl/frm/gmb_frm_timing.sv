// Framer timing stage
//
// Every beat of an enabled line leaves here with one tag per sample, which says
// where the sample sits in its symbol period and which period events apply.
// Each line keeps its own period counter, frame in use and pending requests.
// We precompute the discard length D and the last kept position D + N - 1 for
// the line at the FIFO head in parallel with the period-start test, so a beat
// takes one cycle, and beats of disabled or missing lines are popped unseen.

module gmb_frm_timing
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                                             afe_tim_valid,
    output logic                                             tim_afe_ready,
    input  logic [        LineWidth-1:0]                     afe_tim_line,
    input  logic [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] afe_tim_sample,

    input gmb_line_cfg_t [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t [NUM_LINES-1:0] ctl_line_cmd,

    output logic         tim_teq_valid,
    input  logic         teq_tim_ready,
    output gmb_in_beat_t tim_teq_beat,

    output gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,
    output gmb_frm_event_t  [NUM_LINES-1:0] tim_ctl_event
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;

  typedef logic [PosWidth-1:0] pos_t;

  typedef struct packed {
    logic slip;
    logic stuff;
    logic stuff_refused;
    logic offset;
    logic bank;
    logic frame;
  } period_events_t;

  // Per-line state
  typedef struct packed {
    logic                  start_due;
    logic                  started;
    pos_t                  pos;
    pos_t                  discard;
    pos_t                  last_pos;
    logic [Log2nWidth-1:0] log2n;
    logic [CeWidth-1:0]    ce;
    logic                  bank;
    logic [SeqWidth-1:0]   seq;
    logic [EpochWidth-1:0] epoch;
    period_events_t        events;
  } line_state_t;

  typedef struct packed {
    logic                   slip;
    logic                   stuff;
    logic                   offset;
    logic [OffsetWidth-1:0] offset_value;
    logic                   bank;
  } line_pending_t;

  line_state_t    [     NUM_LINES-1:0]               line_state_q;
  line_state_t                                       line_state_next;
  line_pending_t  [     NUM_LINES-1:0]               line_pending_q;
  logic           [     NUM_LINES-1:0][GenWidth-1:0] line_gen_q;

  // Head of the FIFO
  logic           [LineIndexWidth-1:0]               head_index;
  logic                                              head_line_present;
  logic                                              head_enabled;
  logic                                              head_drop;
  logic                                              head_forward;
  logic                                              head_soft_reset;

  gmb_line_cfg_t                                     head_cfg;
  line_state_t                                       head_state;
  line_pending_t                                     head_pending;
  logic           [      GenWidth-1:0]               head_gen_current;

  // Values of a period that starts in this beat
  period_events_t                                    start_events;
  period_events_t                                    plain_events;
  period_events_t [               1:0]               case_events;
  pos_t           [               1:0]               case_discard;
  pos_t           [               1:0]               case_last_pos;
  gmb_in_beat_t   [               1:0]               case_beat;
  line_state_t    [               1:0]               case_state;
  logic           [               1:0]               case_has_start;
  logic                                              start_stuff_request;
  logic                                              start_base_zero;
  pos_t                                              start_offset;
  pos_t                                              start_adjust;
  pos_t                                              start_keep_mask;
  logic                                              beat_has_start;

  gmb_in_beat_t                                      beat_next;
  gmb_in_beat_t                                      beat_q;
  logic                                              beat_valid_q;
  gmb_frm_event_t [     NUM_LINES-1:0]               event_q;

  assign head_index        = (NUM_LINES > 1) ? afe_tim_line[LineIndexWidth-1:0] : '0;
  assign head_line_present = (32'(afe_tim_line) < NUM_LINES);
  assign head_enabled      = head_line_present && head_cfg.enable;

  // Head line context
  // Selected by compare, so an index past the last line reads zero.
  always_comb begin
    head_cfg         = '0;
    head_state       = '0;
    head_pending     = '0;
    head_soft_reset  = 1'b0;
    head_gen_current = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (head_index == LineIndexWidth'(l)) begin
        head_cfg |= ctl_line_cfg[l];
        head_state |= line_state_q[l];
        head_pending |= line_pending_q[l];
        head_soft_reset |= ctl_line_cmd[l].soft_reset;
        head_gen_current |= line_gen_q[l];
      end
    end
  end

  // Pop control
  // Dropped beats do not wait for the TEQ, and the ready input only passes
  // through this OR gate and the enable of the state flops.
  assign head_drop     = afe_tim_valid && !head_enabled;
  assign tim_afe_ready = teq_tim_ready || head_drop;
  assign head_forward  = afe_tim_valid && head_enabled && teq_tim_ready;

  // Period start values
  // The soft reset comes straight from control's command register. We build
  // the beat once as if no reset came and once as if one did, and the reset
  // only selects between the two at the end. Gating the start values with it
  // put the whole tag chain behind the command register, which missed the
  // clock by 369 ps before buffering in the whole build.
  always_comb begin
    plain_events.frame = (head_cfg.log2n != head_state.log2n) || (head_cfg.ce != head_state.ce);
    plain_events.offset = head_pending.offset;
    plain_events.slip = head_pending.slip;
    plain_events.bank = head_pending.bank;
    start_stuff_request = head_pending.stuff && !plain_events.slip;

    start_offset = plain_events.offset ? pos_t'(head_pending.offset_value) : '0;
    start_base_zero = (head_cfg.ce == '0) && (start_offset == '0);
    plain_events.stuff = start_stuff_request && !start_base_zero;
    plain_events.stuff_refused = start_stuff_request && start_base_zero;

    if (plain_events.slip) begin
      start_adjust = pos_t'(1);
    end else if (plain_events.stuff) begin
      start_adjust = '1;
    end else begin
      start_adjust = '0;
    end

    start_keep_mask  = (pos_t'(1) << head_cfg.log2n) - pos_t'(1);

    case_events[0]   = plain_events;
    case_discard[0]  = pos_t'(head_cfg.ce) + start_offset + start_adjust;
    case_last_pos[0] = pos_t'(head_cfg.ce) + start_offset + start_adjust + start_keep_mask;

    case_events[1]   = '{frame: plain_events.frame, default: 1'b0};
    case_discard[1]  = pos_t'(head_cfg.ce);
    case_last_pos[1] = pos_t'(head_cfg.ce) + start_keep_mask;
  end

  assign start_events = head_soft_reset ? case_events[1] : case_events[0];

  // Sample tags, in time order, without and with a soft reset
  // A soft reset in the same cycle as the beat counts the beat in the new
  // generation, so it restarts the period and cancels the requests here too.
  for (genvar reset_case = 0; reset_case < 2; reset_case++) begin : g_case
    always_comb begin
      line_state_t running;
      logic        start;

      running = head_state;
      start = head_state.start_due || (reset_case == 1);
      case_has_start[reset_case] = 1'b0;
      case_beat[reset_case] = '0;

      for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
        if (start) begin
          case_has_start[reset_case] = 1'b1;
          running.pos = '0;
          running.discard = case_discard[reset_case];
          running.last_pos = case_last_pos[reset_case];
          running.log2n = head_cfg.log2n;
          running.ce = head_cfg.ce;
          running.bank = running.bank ^ case_events[reset_case].bank;
          running.seq = running.started ? running.seq + 1'b1 : running.seq;
          running.started = 1'b1;
          running.epoch = running.epoch +
              EpochWidth'(case_events[reset_case].offset || case_events[reset_case].bank);
          running.events = case_events[reset_case];
        end

        case_beat[reset_case].sample[s] = afe_tim_sample[s];
        case_beat[reset_case].tag[s].line = afe_tim_line;
        case_beat[reset_case].tag[s].log2n = running.log2n;
        case_beat[reset_case].tag[s].pos = running.pos;
        case_beat[reset_case].tag[s].period_start = start;
        case_beat[reset_case].tag[s].keep = (running.pos >= running.discard);
        case_beat[reset_case].tag[s].first_kept = (running.pos == running.discard);
        case_beat[reset_case].tag[s].last_kept = (running.pos == running.last_pos);
        case_beat[reset_case].tag[s].bank = running.bank;
        case_beat[reset_case].tag[s].ev_slip = running.events.slip;
        case_beat[reset_case].tag[s].ev_stuff = running.events.stuff;
        case_beat[reset_case].tag[s].ev_stuff_refused = running.events.stuff_refused;
        case_beat[reset_case].tag[s].ev_offset = running.events.offset;
        case_beat[reset_case].tag[s].ev_bank = running.events.bank;
        case_beat[reset_case].tag[s].ev_frame = running.events.frame;
        case_beat[reset_case].tag[s].seq = running.seq;
        case_beat[reset_case].tag[s].gen = head_gen_current + GenWidth'(reset_case);
        case_beat[reset_case].tag[s].epoch = running.epoch;

        // The sample after the last kept one opens the next period
        start = (running.pos == running.last_pos);
        running.pos = running.pos + 1'b1;
        running.start_due = start;
      end

      case_state[reset_case] = running;
    end
  end

  assign beat_next       = head_soft_reset ? case_beat[1] : case_beat[0];
  assign line_state_next = head_soft_reset ? case_state[1] : case_state[0];
  assign beat_has_start  = head_soft_reset ? case_has_start[1] : case_has_start[0];

  // Line state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        line_state_q[l]           <= '0;
        line_state_q[l].start_due <= 1'b1;
        line_state_q[l].log2n     <= Log2nWidth'(LOG2N_MAX);
      end
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (head_forward && (head_index == LineIndexWidth'(l))) begin
          line_state_q[l] <= line_state_next;
        end else if (ctl_line_cmd[l].soft_reset || !ctl_line_cfg[l].enable) begin
          line_state_q[l].start_due <= 1'b1;
        end
      end
    end
  end

  // Generation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_gen_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (ctl_line_cmd[l].soft_reset) begin
          line_gen_q[l] <= line_gen_q[l] + 1'b1;
        end
      end
    end
  end

  // Pending requests
  // A request that arrives with the beat that starts a period waits for the
  // next period, because the start values were built from the flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pending_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (ctl_line_cmd[l].soft_reset) begin
          line_pending_q[l].slip   <= 1'b0;
          line_pending_q[l].stuff  <= 1'b0;
          line_pending_q[l].offset <= 1'b0;
          line_pending_q[l].bank   <= 1'b0;
        end else begin
          if (head_forward && beat_has_start && (head_index == LineIndexWidth'(l))) begin
            if (start_events.slip) begin
              line_pending_q[l].slip <= 1'b0;
            end
            if (start_events.stuff || start_events.stuff_refused) begin
              line_pending_q[l].stuff <= 1'b0;
            end
            if (start_events.offset) begin
              line_pending_q[l].offset <= 1'b0;
            end
            if (start_events.bank) begin
              line_pending_q[l].bank <= 1'b0;
            end
          end
          if (ctl_line_cmd[l].slip) begin
            line_pending_q[l].slip <= 1'b1;
          end
          if (ctl_line_cmd[l].stuff) begin
            line_pending_q[l].stuff <= 1'b1;
          end
          if (ctl_line_cmd[l].bank_switch) begin
            line_pending_q[l].bank <= 1'b1;
          end
          if (ctl_line_cmd[l].offset_load) begin
            line_pending_q[l].offset       <= 1'b1;
            line_pending_q[l].offset_value <= ctl_line_cmd[l].offset;
          end
        end
      end
    end
  end

  // Output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= head_forward;
    end
  end

  always_ff @(posedge clk) begin
    if (head_forward) begin
      beat_q <= beat_next;
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        event_q[l] <= '0;
        if (head_forward && beat_has_start && (head_index == LineIndexWidth'(l))) begin
          event_q[l].stuff_refused  <= start_events.stuff_refused;
          event_q[l].bank_switched  <= start_events.bank;
          event_q[l].offset_applied <= start_events.offset;
          event_q[l].frame_applied  <= start_events.frame;
        end
      end
    end
  end

  assign tim_teq_valid = beat_valid_q;
  assign tim_teq_beat  = beat_q;
  assign tim_ctl_event = event_q;

  // Status
  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      tim_ctl_status[l].active_bank = line_state_q[l].bank;
      tim_ctl_status[l].bank_pending = line_pending_q[l].bank;
      tim_ctl_status[l].slip_pending = line_pending_q[l].slip;
      tim_ctl_status[l].stuff_pending = line_pending_q[l].stuff;
      tim_ctl_status[l].offset_pending = line_pending_q[l].offset;
      tim_ctl_status[l].frame_pending  = (ctl_line_cfg[l].log2n != line_state_q[l].log2n) ||
                                         (ctl_line_cfg[l].ce != line_state_q[l].ce);
      tim_ctl_status[l].log2n = line_state_q[l].log2n;
      tim_ctl_status[l].gen = line_gen_q[l];
      tim_ctl_status[l].epoch = line_state_q[l].epoch;
      tim_ctl_status[l].seq = line_state_q[l].seq;
    end
  end

  // Register fields and commands that belong to other units
  logic unused_line_inputs;
  assign unused_line_inputs = ^{ctl_line_cfg, ctl_line_cmd, head_cfg};

endmodule
