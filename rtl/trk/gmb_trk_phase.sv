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
    end else if (busy_q) begin
      if (!half_q) begin
        // Subtrahends go in inverted, and the add cycle supplies the carry
        vec_x_shift_q <= vec_y_q[VecWidth-1] ? (vec_x_q >>> step_q) : ~(vec_x_q >>> step_q);
        vec_y_shift_q <= vec_y_q[VecWidth-1] ? ~(vec_y_q >>> step_q) : (vec_y_q >>> step_q);
        vec_angle_q   <= vec_y_q[VecWidth-1] ? ~vec_angle(step_q) : vec_angle(step_q);
        vec_down_q    <= !vec_y_q[VecWidth-1];
      end else begin
        vec_x_q <= vec_x_q + vec_y_shift_q + vec_t'(!vec_down_q);
        vec_y_q <= vec_y_q + vec_x_shift_q + vec_t'(vec_down_q);
        vec_z_q <= vec_z_q + vec_angle_q + phase_t'(!vec_down_q);
      end
    end
  end

  assign phase = zero_q ? '0 : vec_z_q;

endmodule
