// Symbol bookkeeping of the pilot tracker from the sample tags
//
// Each line keeps one open symbol from its first kept sample to its last. The
// symbol stays measurable only while the loop is active, its generation and
// frame size hold, and no restart comes between. At the last kept sample a
// record goes to the loop, in the same order as the Goertzel bins that follow.
// Restarts seen in the tags travel in the same queue, so that the loop applies
// them only after the updates of the symbols that ended before them. A start
// from idle or a pilot write arms the line, and the loop measures nothing until
// two period starts have passed and the line's coefficient jobs have ended.

module gmb_trk_watch
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter  int unsigned NUM_LINES        = 1,
    parameter  int unsigned SAMPLES_PER_BEAT = 2,
    localparam int unsigned LineIndexWidth   = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                   beat_valid,
    input logic                                   beat_dropped,
    input gmb_sample_tag_t [SAMPLES_PER_BEAT-1:0] beat_tag,

    input logic      [NUM_LINES-1:0]                 loop_active,
    input logic      [NUM_LINES-1:0]                 loop_slip_pending,
    input logic      [NUM_LINES-1:0]                 loop_stuff_pending,
    input logic      [NUM_LINES-1:0]                 pilot_write,
    input trk_coef_t [NUM_LINES-1:0][ PilotsMax-1:0] coef,
    input logic      [NUM_LINES-1:0][Log2nWidth-1:0] coef_log2n,
    input logic      [NUM_LINES-1:0]                 coef_busy,

    output logic                              end_valid,
    output trk_sym_end_t                      end_record,
    output logic                              start_valid,
    output logic         [LineIndexWidth-1:0] start_line,
    output logic         [      SeqWidth-1:0] start_seq,
    output logic signed  [               1:0] start_move,
    output logic                              start_clear,
    output logic                              start_refused,
    output logic         [     NUM_LINES-1:0] line_armed
);

  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned ArmWidth = 2;
  localparam logic [ArmWidth-1:0] ArmPeriods = ArmWidth'(2);

  typedef struct packed {
    logic                  open;
    logic [PilotsMax-1:0]  take;
    logic signed [1:0]     move;
    logic                  recapture;
    logic [SeqWidth-1:0]   seq;
    logic [GenWidth-1:0]   gen;
    logic [Log2nWidth-1:0] log2n;
  } open_sym_t;

  // The loop as it will be once it has taken every record sent so far
  typedef struct packed {
    logic                  running;
    logic [GenWidth-1:0]   gen;
    logic [Log2nWidth-1:0] log2n;
  } loop_view_t;

  open_sym_t                         open_q             [NUM_LINES];
  open_sym_t                         open_next;
  loop_view_t                        view_q             [NUM_LINES];
  loop_view_t                        view_next;
  logic         [      ArmWidth-1:0] arm_q              [NUM_LINES];
  logic         [      ArmWidth-1:0] arm_next;
  logic         [LineIndexWidth-1:0] beat_line;
  logic                              beat_restart_sent;
  logic                              beat_end;
  trk_sym_end_t                      beat_record;
  logic                              beat_start;
  logic         [      SeqWidth-1:0] beat_start_seq;
  logic signed  [               1:0] beat_start_move;
  logic                              beat_start_clear;
  logic                              beat_start_refused;

  function automatic logic signed [1:0] tag_move(input logic slip, input logic stuff,
                                                 input logic refused);
    if (slip) begin
      return 2'sd1;
    end
    if (stuff && !refused) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  assign beat_line = LineIndexWidth'(beat_tag[0].line) & LineMask;

  // Samples of the beat in time order
  always_comb begin
    logic line_active;
    logic sample_restart;
    open_next          = open_q[beat_line&LineMask];
    view_next          = view_q[beat_line&LineMask];
    beat_restart_sent  = 1'b0;
    beat_end           = 1'b0;
    beat_record        = '0;
    beat_start         = 1'b0;
    beat_start_seq     = '0;
    beat_start_move    = '0;
    beat_start_clear   = 1'b0;
    beat_start_refused = 1'b0;
    line_active        = loop_active[beat_line&LineMask];
    arm_next           = arm_q[beat_line&LineMask];
    if (!line_active || pilot_write[beat_line&LineMask]) begin
      open_next.open    = 1'b0;
      view_next.running = 1'b0;
      arm_next          = ArmPeriods;
    end
    for (int j = 0; j < SAMPLES_PER_BEAT; j++) begin
      sample_restart = 1'b0;

      // Period start: the move that applied and the end of a pending request
      if (beat_tag[j].period_start) begin
        beat_start = 1'b1;
        beat_start_seq = beat_tag[j].seq;
        beat_start_move =
            tag_move(beat_tag[j].ev_slip, beat_tag[j].ev_stuff, beat_tag[j].ev_stuff_refused);
        beat_start_clear = beat_tag[j].ev_slip || beat_tag[j].ev_stuff || beat_tag[j].ev_stuff_refused;
        beat_start_refused = beat_tag[j].ev_stuff_refused;
        if (beat_tag[j].ev_frame && line_active) begin
          sample_restart = 1'b1;
        end
        if (line_active && (arm_next != '0)) begin
          arm_next = arm_next - 1'b1;
        end
      end

      // A new generation or frame size restarts a running loop
      if (view_next.running &&
          ((beat_tag[j].gen != view_next.gen) || (beat_tag[j].log2n != view_next.log2n))) begin
        sample_restart = 1'b1;
      end

      // A restart of a loop that is already waiting changes nothing, so only
      // one that follows a measured symbol is sent
      if (sample_restart) begin
        beat_restart_sent = beat_restart_sent || view_next.running;
        view_next.running = 1'b0;
      end
      if (sample_restart || (beat_tag[j].gen != open_next.gen) || (beat_tag[j].log2n != open_next.log2n)) begin
        open_next.open = 1'b0;
      end

      // Open at the first kept sample
      if (beat_tag[j].first_kept) begin
        open_next.open = line_active && !beat_tag[j].ev_frame && (arm_next == '0) &&
            !coef_busy[beat_line&LineMask];
        open_next.gen = beat_tag[j].gen;
        open_next.log2n = beat_tag[j].log2n;
        open_next.seq = beat_tag[j].seq;
        open_next.move =
            tag_move(beat_tag[j].ev_slip, beat_tag[j].ev_stuff, beat_tag[j].ev_stuff_refused);
        open_next.recapture = beat_tag[j].ev_bank || beat_tag[j].ev_offset;
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          open_next.take[pilot] = coef[beat_line&LineMask][pilot].valid &&
              (coef_log2n[beat_line&LineMask] == beat_tag[j].log2n);
        end
      end

      // A sample lost at the Goertzel queue spoils its symbol
      if (beat_dropped && beat_tag[j].keep) begin
        open_next.open = 1'b0;
      end

      // Close at the last kept sample. A symbol whose last sample was dropped
      // has no bins, so it gets no record either.
      if (beat_tag[j].last_kept && !beat_dropped) begin
        beat_end                  = 1'b1;
        beat_record.ended         = 1'b1;
        beat_record.measured      = open_next.open && (open_next.take != '0);
        beat_record.take          = open_next.take;
        beat_record.move          = open_next.move;
        beat_record.recapture     = open_next.recapture;
        beat_record.seq           = open_next.seq;
        beat_record.log2n         = open_next.log2n;
        beat_record.slip_pending  = loop_slip_pending[beat_line&LineMask];
        beat_record.stuff_pending = loop_stuff_pending[beat_line&LineMask];
        open_next.open            = 1'b0;
        if (beat_record.measured && !view_next.running) begin
          view_next.running = 1'b1;
          view_next.gen     = open_next.gen;
          view_next.log2n   = open_next.log2n;
        end
      end
    end

    // A restart in the same beat as a symbol end is applied after its update.
    // Where the restart came first the symbol is not measured, so the order
    // makes no difference there.
    beat_record.line    = beat_tag[0].line;
    beat_record.restart = beat_restart_sent;
  end

  // Open symbols and the loop view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        open_q[line] <= '0;
        view_q[line] <= '0;
        arm_q[line]  <= ArmPeriods;
      end
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (beat_valid && (beat_line == LineIndexWidth'(line))) begin
          open_q[line] <= open_next;
          view_q[line] <= view_next;
          arm_q[line]  <= arm_next;
        end else if (!loop_active[line] || pilot_write[line]) begin
          open_q[line].open    <= 1'b0;
          view_q[line].running <= 1'b0;
          arm_q[line]          <= ArmPeriods;
        end
      end
    end
  end

  // Records that reach the loop while a line is armed belong to symbols that
  // opened before the start or the pilot write, and the loop drops them
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      line_armed[line] = (arm_q[line] != '0);
    end
  end

  // Records and period starts, one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid   <= 1'b0;
      start_valid <= 1'b0;
    end else begin
      end_valid   <= beat_valid && (beat_end || beat_restart_sent);
      start_valid <= beat_valid && beat_start;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && (beat_end || beat_restart_sent)) begin
      end_record <= beat_record;
    end
    if (beat_valid && beat_start) begin
      start_line <= beat_line;
      start_seq <= beat_start_seq;
      start_move <= beat_start_move;
      start_clear <= beat_start_clear;
      start_refused <= beat_start_refused;
    end
  end

endmodule
