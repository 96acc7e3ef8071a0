// Slicer and decision error for loadings of 0 to 15 bits
//
// The first stage picks the nearest odd level on each axis, clamped to the
// loading's square or cross constellation, and compares the magnitudes of Z.
// The second stage pulls a cross-constellation corner decision back onto the
// cross and forms the error. The error and the decision appear two cycles
// after the input.

module gmb_feq_slicer
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     slice_valid,
    input  logic [      EqWidth-1:0] slice_z_re,
    input  logic [      EqWidth-1:0] slice_z_im,
    input  logic [    BitsWidth-1:0] slice_bits,
    output logic [     ErrWidth-1:0] slice_e_re,
    output logic [     ErrWidth-1:0] slice_e_im,
    output logic [DecisionWidth-1:0] slice_d_re,
    output logic [DecisionWidth-1:0] slice_d_im
);

  localparam int unsigned LevelShift = EqFracBits + 1;
  localparam int unsigned FloorWidth = EqWidth - LevelShift;
  localparam int unsigned OddWidth = FloorWidth + 1;
  localparam int unsigned LimitWidth = DecisionWidth - 1;
  localparam int unsigned MagnitudeWidth = EqWidth;
  localparam int unsigned SumWidth = EqWidth + 1;
  localparam int unsigned DiffWidth = EqWidth + 2;
  localparam int signed ErrMax = (1 <<< (ErrWidth - 1)) - 1;
  localparam int signed ErrMin = -(1 <<< (ErrWidth - 1));
  localparam logic [BitsWidth-1:0] BitsNone = BitsWidth'(0);
  localparam logic [BitsWidth-1:0] BitsTwoPoint = BitsWidth'(1);
  localparam logic [BitsWidth-1:0] BitsEightPoint = BitsWidth'(3);
  localparam logic [BitsWidth-1:0] BitsFirstCross = BitsWidth'(5);

  typedef struct packed {
    logic [LimitWidth-1:0] limit_re;
    logic [LimitWidth-1:0] limit_im;
    logic                  cross_shape;
    logic [LimitWidth-1:0] corner;
  } limits_t;

  // Level limits per loading. Even b = 2m is a square with levels up to
  // 2^m - 1. Odd b = 2m + 1 from 5 up is a cross whose arms reach
  // 3 x 2^(m-1) - 1 and whose corners beyond 2^m are cut off.
  function automatic limits_t loading_limits(input logic [BitsWidth-1:0] bits);
    int unsigned half;
    limits_t     limits;
    half   = int'(bits) >> 1;
    limits = '0;
    if (bits == BitsEightPoint) begin
      limits.limit_re = LimitWidth'(3);
      limits.limit_im = LimitWidth'(1);
    end else if (bits[0] == 1'b0) begin
      limits.limit_re = LimitWidth'((1 << half) - 1);
      limits.limit_im = LimitWidth'((1 << half) - 1);
    end else if (bits >= BitsFirstCross) begin
      limits.limit_re = LimitWidth'(3 * (1 << (half - 1)) - 1);
      limits.limit_im = LimitWidth'(3 * (1 << (half - 1)) - 1);
      limits.cross_shape    = 1'b1;
      limits.corner   = LimitWidth'(1 << half);
    end
    return limits;
  endfunction

  function automatic logic signed [DecisionWidth-1:0] clamp_level(
      input logic signed [OddWidth-1:0] level, input logic [LimitWidth-1:0] limit);
    logic signed [OddWidth-1:0] bound;
    bound = OddWidth'(limit);
    if (level > bound) begin
      return DecisionWidth'(bound);
    end
    if (level < -bound) begin
      return DecisionWidth'(-bound);
    end
    return DecisionWidth'(level);
  endfunction

  function automatic logic [MagnitudeWidth-1:0] magnitude(input logic signed [EqWidth-1:0] value);
    return value[EqWidth-1] ? MagnitudeWidth'(-value) : MagnitudeWidth'(value);
  endfunction

  function automatic logic [LimitWidth-1:0] decision_magnitude(
      input logic signed [DecisionWidth-1:0] decision);
    return decision[DecisionWidth-1] ? LimitWidth'(-decision) : LimitWidth'(decision);
  endfunction

  function automatic logic [ErrWidth-1:0] decision_error(input logic signed [EqWidth-1:0] z,
                                                         input logic signed [DecisionWidth-1:0] d);
    logic signed [DiffWidth-1:0] difference;
    difference = DiffWidth'(z) - (DiffWidth'(d) <<< EqFracBits);
    if (difference > DiffWidth'(ErrMax)) begin
      return ErrWidth'(ErrMax);
    end
    if (difference < DiffWidth'(ErrMin)) begin
      return ErrWidth'(ErrMin);
    end
    return ErrWidth'(difference);
  endfunction

  logic                            step_fix_q;
  limits_t                         limits;
  logic signed [     OddWidth-1:0] odd_re;
  logic signed [     OddWidth-1:0] odd_im;
  logic signed [     SumWidth-1:0] axis_sum;
  logic signed [DecisionWidth-1:0] level_re;
  logic signed [DecisionWidth-1:0] level_im;
  logic signed [DecisionWidth-1:0] level_re_q;
  logic signed [DecisionWidth-1:0] level_im_q;
  logic signed [      EqWidth-1:0] z_re_q;
  logic signed [      EqWidth-1:0] z_im_q;
  logic        [    BitsWidth-1:0] bits_q;
  logic                            cross_q;
  logic        [   LimitWidth-1:0] corner_q;
  logic                            re_smaller_q;
  logic signed [DecisionWidth-1:0] decision_re;
  logic signed [DecisionWidth-1:0] decision_im;
  logic signed [DecisionWidth-1:0] cut_re;
  logic signed [DecisionWidth-1:0] cut_im;
  logic                            in_corner;
  logic        [     ErrWidth-1:0] e_re_q;
  logic        [     ErrWidth-1:0] e_im_q;
  logic signed [DecisionWidth-1:0] d_re_q;
  logic signed [DecisionWidth-1:0] d_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_fix_q <= 1'b0;
    end else begin
      step_fix_q <= slice_valid;
    end
  end

  // Nearest odd level per axis
  assign limits   = loading_limits(slice_bits);
  assign odd_re   = $signed({slice_z_re[EqWidth-1:LevelShift], 1'b1});
  assign odd_im   = $signed({slice_z_im[EqWidth-1:LevelShift], 1'b1});
  assign axis_sum = SumWidth'($signed(slice_z_re)) + SumWidth'($signed(slice_z_im));

  always_comb begin
    if (slice_bits == BitsTwoPoint) begin
      level_re = axis_sum[SumWidth-1] ? -DecisionWidth'(1) : DecisionWidth'(1);
      level_im = level_re;
    end else begin
      level_re = clamp_level(odd_re, limits.limit_re);
      level_im = clamp_level(odd_im, limits.limit_im);
    end
  end

  always_ff @(posedge clk) begin
    if (slice_valid) begin
      level_re_q   <= level_re;
      level_im_q   <= level_im;
      z_re_q       <= $signed(slice_z_re);
      z_im_q       <= $signed(slice_z_im);
      bits_q       <= slice_bits;
      cross_q      <= limits.cross_shape;
      corner_q     <= limits.corner;
      re_smaller_q <= magnitude(slice_z_re) <= magnitude(slice_z_im);
    end
  end

  // Cross corners
  assign in_corner = cross_q && (decision_magnitude(
      level_re_q
  ) > corner_q) && (decision_magnitude(
      level_im_q
  ) > corner_q);
  assign cut_re = level_re_q[DecisionWidth-1] ? -DecisionWidth'(corner_q - 1'b1)
      : DecisionWidth'(corner_q - 1'b1);
  assign cut_im = level_im_q[DecisionWidth-1] ? -DecisionWidth'(corner_q - 1'b1)
      : DecisionWidth'(corner_q - 1'b1);

  always_comb begin
    decision_re = level_re_q;
    decision_im = level_im_q;
    if (in_corner && re_smaller_q) begin
      decision_re = cut_re;
    end else if (in_corner) begin
      decision_im = cut_im;
    end
  end

  // Error and decision
  always_ff @(posedge clk) begin
    if (step_fix_q) begin
      d_re_q <= decision_re;
      d_im_q <= decision_im;
      if (bits_q == BitsNone) begin
        e_re_q <= '0;
        e_im_q <= '0;
      end else begin
        e_re_q <= decision_error(z_re_q, decision_re);
        e_im_q <= decision_error(z_im_q, decision_im);
      end
    end
  end

  assign slice_e_re = e_re_q;
  assign slice_e_im = e_im_q;
  assign slice_d_re = d_re_q;
  assign slice_d_im = d_im_q;

endmodule
