// Pilot coefficients and reciprocals
//
// A job recomputes both pilots of one line after a pilot register write or a
// change of the line's frame size. For each pilot a rotation CORDIC in turns
// forms cos and sin of 2 pi k / N over 40 two-cycle steps while a restoring
// divider forms floor(2^40 / k) beside it. Lines with a job pending are served
// lowest first, one at a time.

module gmb_trk_coef
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    input trk_pilot_cfg_t [NUM_LINES-1:0][ PilotsMax-1:0] pilot_cfg,
    input logic           [NUM_LINES-1:0]                 pilot_write,
    input logic           [NUM_LINES-1:0][Log2nWidth-1:0] frame_log2n,

    output trk_coef_t [NUM_LINES-1:0][ PilotsMax-1:0] coef,
    output logic      [NUM_LINES-1:0][Log2nWidth-1:0] coef_log2n,
    output logic      [NUM_LINES-1:0]                 coef_busy
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;
  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned StepWidth = $clog2(RotSteps);
  localparam int unsigned QuotientBits = RecipWidth;
  localparam int unsigned AngleIndexWidth = PilotIndexWidth + 1;
  localparam int unsigned AngleLog2n = 14;

  typedef enum logic [2:0] {
    JobIdle,
    JobSetup,
    JobLoad,
    JobRotate,
    JobFinish
  } job_state_e;

  typedef logic signed [RotWidth-1:0] rot_t;
  typedef logic signed [AngleWidth-1:0] angle_t;

  // Job bookkeeping
  logic           [      NUM_LINES-1:0] job_pending_q;
  logic           [     Log2nWidth-1:0] frame_seen_q       [NUM_LINES];
  logic           [      NUM_LINES-1:0] job_event;
  job_state_e                           job_state_q;
  logic           [ LineIndexWidth-1:0] job_line_q;
  logic                                 job_pilot_q;
  logic           [     Log2nWidth-1:0] job_log2n_q;
  logic           [      NUM_LINES-1:0] job_pick;
  logic           [ LineIndexWidth-1:0] job_pick_line;
  logic                                 job_start;

  // Pilot under work
  trk_pilot_cfg_t                       pilot_cfg_now;
  logic                                 pilot_ok;
  logic           [AngleIndexWidth-1:0] pilot_angle;
  logic           [AngleIndexWidth-1:0] pilot_angle_folded;
  logic                                 pilot_ok_q;
  logic                                 pilot_neg_q;
  logic           [PilotIndexWidth-1:0] pilot_index_q;
  logic           [AngleIndexWidth-1:0] pilot_folded_q;

  // CORDIC and divider
  rot_t                                 rot_x_q;
  rot_t                                 rot_y_q;
  angle_t                               rot_z_q;
  rot_t                                 rot_x_shift_q;
  rot_t                                 rot_y_shift_q;
  angle_t                               rot_angle_q;
  logic                                 rot_up_q;
  logic           [      StepWidth-1:0] rot_step_q;
  logic                                 rot_half_q;
  logic           [PilotIndexWidth-1:0] div_rem_q;
  logic           [  PilotIndexWidth:0] div_trial;
  logic           [   QuotientBits-1:0] div_quot_q;
  logic           [      StepWidth-1:0] div_step_q;
  logic                                 div_busy_q;
  coef_t                                rot_cos;
  coef_t                                rot_sin;

  // New frame sizes and pilot writes
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      job_event[line] = pilot_write[line] || (frame_log2n[line] != frame_seen_q[line]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        frame_seen_q[line] <= '0;
      end
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        frame_seen_q[line] <= frame_log2n[line];
      end
    end
  end

  // Lowest pending line first
  assign job_pick = job_pending_q & (~job_pending_q + 1'b1);

  always_comb begin
    job_pick_line = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (job_pick[line]) begin
        job_pick_line = LineIndexWidth'(line);
      end
    end
  end

  assign job_start = (job_state_q == JobIdle) && (job_pending_q != '0);

  // A line is busy from its request until its last job writes the results
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      coef_busy[line] = job_event[line] || job_pending_q[line] ||
          ((job_state_q != JobIdle) && ((job_line_q & LineMask) == LineIndexWidth'(line)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pending_q <= '0;
    end else begin
      job_pending_q <= (job_pending_q & ~(job_start ? job_pick : '0)) | job_event;
    end
  end

  // Pilot range check against the job's frame size
  always_comb begin
    pilot_cfg_now = pilot_cfg[job_line_q&LineMask][job_pilot_q];
    pilot_ok = pilot_cfg_now.enable && (pilot_cfg_now.index != '0) &&
        (job_log2n_q >= Log2nWidth'(Log2nMin)) && (job_log2n_q <= Log2nWidth'(LOG2N_MAX)) &&
        (AngleIndexWidth'(pilot_cfg_now.index) < (AngleIndexWidth'(1) << (job_log2n_q - 1'b1)));
    pilot_angle = AngleIndexWidth'(pilot_cfg_now.index) << (Log2nWidth'(AngleLog2n) - job_log2n_q);
    pilot_angle_folded = (pilot_angle > AngleIndexWidth'(QuarterTurn)) ?
        AngleIndexWidth'(HalfTurn) - pilot_angle : pilot_angle;
  end

  // Job sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q <= JobIdle;
      job_line_q  <= '0;
      job_pilot_q <= 1'b0;
      job_log2n_q <= '0;
      rot_step_q  <= '0;
      rot_half_q  <= 1'b0;
    end else begin
      unique case (job_state_q)
        JobIdle: begin
          if (job_start) begin
            job_state_q <= JobSetup;
            job_line_q  <= job_pick_line;
            job_pilot_q <= 1'b0;
            job_log2n_q <= frame_log2n[job_pick_line&LineMask];
          end
        end
        JobSetup: job_state_q <= JobLoad;
        JobLoad: begin
          job_state_q <= JobRotate;
          rot_step_q  <= '0;
          rot_half_q  <= 1'b0;
        end
        JobRotate: begin
          rot_half_q <= !rot_half_q;
          if (rot_half_q) begin
            if (rot_step_q == StepWidth'(RotSteps - 1)) begin
              job_state_q <= JobFinish;
            end else begin
              rot_step_q <= rot_step_q + 1'b1;
            end
          end
        end
        default: begin
          if (job_pilot_q) begin
            job_state_q <= JobIdle;
          end else begin
            job_state_q <= JobSetup;
            job_pilot_q <= 1'b1;
          end
        end
      endcase
    end
  end

  // The CORDIC words keep the carry out of their low half apart, and it joins
  // the upper half one add later. Both halves of an add then run side by side
  // with no carry between them, because one carry chain over the whole word
  // missed the clock. The shift cycle and the results see the words with the
  // carry added.
  localparam int unsigned SplitLow = RotWidth / 2;

  logic [2:0] rot_carry_q;
  rot_t rot_x;
  rot_t rot_y;
  angle_t rot_z;

  assign rot_x = {rot_x_q[RotWidth-1:SplitLow] + rot_carry_q[0], rot_x_q[SplitLow-1:0]};
  assign rot_y = {rot_y_q[RotWidth-1:SplitLow] + rot_carry_q[1], rot_y_q[SplitLow-1:0]};
  assign rot_z = {rot_z_q[AngleWidth-1:SplitLow] + rot_carry_q[2], rot_z_q[SplitLow-1:0]};

  // One add: the low half's sum with its carry out on top, and the upper
  // half's sum with the carry left over from the previous add
  function automatic logic [AngleWidth:0] add_deferred(input angle_t a, input angle_t b,
                                                       input logic carry_in, input logic carry_low);
    logic [SplitLow:0] low;
    logic [AngleWidth-SplitLow-1:0] high;
    low = {1'b0, a[SplitLow-1:0]} + {1'b0, b[SplitLow-1:0]} + (SplitLow + 1)'(carry_in);
    high = a[AngleWidth-1:SplitLow] + b[AngleWidth-1:SplitLow] +
        (AngleWidth - SplitLow)'(carry_low);
    return {low[SplitLow], high, low[SplitLow-1:0]};
  endfunction

  logic [AngleWidth:0] rot_x_next;
  logic [AngleWidth:0] rot_y_next;
  logic [AngleWidth:0] rot_z_next;
  angle_t rot_angle_step;

  assign rot_x_next = add_deferred(
      angle_t'(rot_x_q), angle_t'(rot_y_shift_q), rot_up_q, rot_carry_q[0]
  );
  assign rot_y_next = add_deferred(
      angle_t'(rot_y_q), angle_t'(rot_x_shift_q), !rot_up_q, rot_carry_q[1]
  );
  assign rot_z_next = add_deferred(rot_z_q, rot_angle_q, rot_up_q, rot_carry_q[2]);

  assign rot_angle_step = angle_t'(rot_angle(6'(rot_step_q)));

  // CORDIC: shift in one cycle, add in the next. Subtrahends go in inverted,
  // and the add supplies the carry.
  always_ff @(posedge clk) begin
    if (job_state_q == JobSetup) begin
      pilot_ok_q    <= pilot_ok;
      pilot_index_q <= pilot_cfg_now.index;
      pilot_neg_q   <= (pilot_angle > AngleIndexWidth'(QuarterTurn));
      pilot_folded_q <= pilot_angle_folded;
    end else if (job_state_q == JobLoad) begin
      rot_x_q <= RotGain;
      rot_y_q <= '0;
      rot_z_q <= angle_t'({1'b0, pilot_folded_q}) <<< AngleUnitShift;
      rot_carry_q <= '0;
    end else if (job_state_q == JobRotate) begin
      if (!rot_half_q) begin
        rot_x_shift_q <= rot_z[AngleWidth-1] ? ~(rot_x >>> rot_step_q) : (rot_x >>> rot_step_q);
        rot_y_shift_q <= rot_z[AngleWidth-1] ? (rot_y >>> rot_step_q) : ~(rot_y >>> rot_step_q);
        rot_angle_q <= rot_z[AngleWidth-1] ? rot_angle_step : ~rot_angle_step;
        rot_up_q <= !rot_z[AngleWidth-1];
      end else begin
        rot_x_q <= rot_t'(rot_x_next[AngleWidth-1:0]);
        rot_y_q <= rot_t'(rot_y_next[AngleWidth-1:0]);
        rot_z_q <= rot_z_next[AngleWidth-1:0];
        rot_carry_q <= {rot_z_next[AngleWidth], rot_y_next[AngleWidth], rot_x_next[AngleWidth]};
      end
    end
  end

  // Divider: one quotient bit of 2^40 / k per cycle
  assign div_trial = {div_rem_q, (div_step_q == '0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
      div_step_q <= '0;
    end else if (job_state_q == JobLoad) begin
      div_busy_q <= 1'b1;
      div_step_q <= '0;
    end else if (div_busy_q) begin
      div_step_q <= div_step_q + 1'b1;
      div_busy_q <= (div_step_q != StepWidth'(QuotientBits - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (job_state_q == JobLoad) begin
      div_rem_q  <= '0;
      div_quot_q <= '0;
    end else if (div_busy_q) begin
      if (div_trial >= {1'b0, pilot_index_q}) begin
        div_rem_q  <= PilotIndexWidth'(div_trial - {1'b0, pilot_index_q});
        div_quot_q <= {div_quot_q[QuotientBits-2:0], 1'b1};
      end else begin
        div_rem_q  <= PilotIndexWidth'(div_trial);
        div_quot_q <= {div_quot_q[QuotientBits-2:0], 1'b0};
      end
    end
  end

  // Round to 36 fraction bits
  always_comb begin
    rot_cos = coef_t'((rot_x + (rot_t'(1) <<< (RotOutShift - 1))) >>> RotOutShift);
    rot_sin = coef_t'((rot_y + (rot_t'(1) <<< (RotOutShift - 1))) >>> RotOutShift);
    if (pilot_neg_q) begin
      rot_cos = -rot_cos;
    end
  end

  // Results, withdrawn at once by a new request for the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef       <= '0;
      coef_log2n <= '0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (job_event[line]) begin
          for (int pilot = 0; pilot < PilotsMax; pilot++) begin
            coef[line][pilot].valid <= 1'b0;
          end
        end
      end
      if (job_state_q == JobFinish) begin
        coef[job_line_q&LineMask][job_pilot_q].valid <= pilot_ok_q && !job_pending_q[job_line_q&LineMask] &&
            !job_event[job_line_q&LineMask];
        coef[job_line_q&LineMask][job_pilot_q].cos <= pilot_ok_q ? rot_cos : '0;
        coef[job_line_q&LineMask][job_pilot_q].sin <= pilot_ok_q ? rot_sin : '0;
        coef[job_line_q&LineMask][job_pilot_q].recip <= pilot_ok_q ? div_quot_q : '0;
        coef_log2n[job_line_q&LineMask] <= job_log2n_q;
      end
    end
  end

endmodule
