// Phase of one bin by a vectoring CORDIC in 2^-32 turn, two cycles per step

module gmb_trk_phase
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input bin_t bin_re,
    input bin_t bin_im,

    output logic   done,
    output phase_t phase
);

  localparam int unsigned StepWidth = $clog2(VecSteps);
  localparam phase_t HalfTurnPhase = phase_t'(1) << (PhaseWidth - 1);
  localparam int unsigned SplitLow = VecWidth / 2;

  typedef logic signed [VecWidth-1:0] vec_t;

  logic                   busy_q;
  logic                   half_q;
  logic   [StepWidth-1:0] step_q;
  vec_t                   vec_x_q;
  vec_t                   vec_y_q;
  vec_t                   vec_x_shift_q;
  vec_t                   vec_y_shift_q;
  phase_t                 vec_z_q;
  phase_t                 vec_angle_q;
  logic                   vec_down_q;
  logic                   zero_q;

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      half_q <= 1'b0;
      step_q <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q <= 1'b1;
        half_q <= 1'b0;
        step_q <= '0;
      end else if (busy_q) begin
        half_q <= !half_q;
        if (half_q) begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(VecSteps - 1)) begin
            busy_q <= 1'b0;
            done   <= 1'b1;
          end
        end
      end
    end
  end

  // A zero bin has no direction and reads as phase zero
  always_ff @(posedge clk) begin
    if (start) begin
      zero_q <= (bin_re == '0) && (bin_im == '0);
    end
  end

  // x and y keep the carry out of their low half apart, and it joins the
  // upper half one add later. Both halves of an add then run side by side with
  // no carry between them, because one carry chain over 48 bits missed the
  // clock. The shift cycle sees the words with the carry added.
  logic [1:0] vec_carry_q;
  vec_t vec_x;
  vec_t vec_y;
  logic [VecWidth:0] vec_x_next;
  logic [VecWidth:0] vec_y_next;

  assign vec_x = {vec_x_q[VecWidth-1:SplitLow] + vec_carry_q[0], vec_x_q[SplitLow-1:0]};
  assign vec_y = {vec_y_q[VecWidth-1:SplitLow] + vec_carry_q[1], vec_y_q[SplitLow-1:0]};

  // One add: the low half's sum with its carry out on top, and the upper
  // half's sum with the carry left over from the previous add
  function automatic logic [VecWidth:0] add_deferred(input vec_t a, input vec_t b,
                                                     input logic carry_in, input logic carry_low);
    logic [SplitLow:0] low;
    logic [VecWidth-SplitLow-1:0] high;
    low  = {1'b0, a[SplitLow-1:0]} + {1'b0, b[SplitLow-1:0]} + (SplitLow + 1)'(carry_in);
    high = a[VecWidth-1:SplitLow] + b[VecWidth-1:SplitLow] + (VecWidth - SplitLow)'(carry_low);
    return {low[SplitLow], high, low[SplitLow-1:0]};
  endfunction

  assign vec_x_next = add_deferred(vec_x_q, vec_y_shift_q, !vec_down_q, vec_carry_q[0]);
  assign vec_y_next = add_deferred(vec_y_q, vec_x_shift_q, vec_down_q, vec_carry_q[1]);

  // Left half-plane folds over by half a turn
  always_ff @(posedge clk) begin
    if (start) begin
      if (bin_re < 0) begin
        vec_x_q <= -(vec_t'(bin_re) <<< VecGuardBits);
        vec_y_q <= -(vec_t'(bin_im) <<< VecGuardBits);
        vec_z_q <= HalfTurnPhase;
      end else begin
        vec_x_q <= vec_t'(bin_re) <<< VecGuardBits;
        vec_y_q <= vec_t'(bin_im) <<< VecGuardBits;
        vec_z_q <= '0;
      end
      vec_carry_q <= '0;
    end else if (busy_q) begin
      if (!half_q) begin
        // Subtrahends go in inverted, and the add cycle supplies the carry
        vec_x_shift_q <= vec_y[VecWidth-1] ? (vec_x >>> step_q) : ~(vec_x >>> step_q);
        vec_y_shift_q <= vec_y[VecWidth-1] ? ~(vec_y >>> step_q) : (vec_y >>> step_q);
        vec_angle_q   <= vec_y[VecWidth-1] ? ~vec_angle(step_q) : vec_angle(step_q);
        vec_down_q    <= !vec_y[VecWidth-1];
      end else begin
        vec_x_q <= vec_t'(vec_x_next[VecWidth-1:0]);
        vec_y_q <= vec_t'(vec_y_next[VecWidth-1:0]);
        vec_carry_q <= {vec_y_next[VecWidth], vec_x_next[VecWidth]};
        vec_z_q <= vec_z_q + vec_angle_q + phase_t'(!vec_down_q);
      end
    end
  end

  assign phase = zero_q ? '0 : vec_z_q;

endmodule
