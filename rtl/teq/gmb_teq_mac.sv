// TEQ multiply, adder tree, accumulate, round and saturate
//
// Each cycle may bring one group of MULTS sample and tap pairs. The products
// go through an adder tree with one add per stage, and the accumulator adds
// the groups of one output sample. The finished sum is rounded, shifted and
// saturated in three further stages, and the pipeline never stalls.

module gmb_teq_mac
  import gmb_pkg::*;
#(
    parameter int unsigned MULTS = 8,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    localparam int unsigned SampleIndexWidth = (SAMPLES_PER_BEAT > 1) ? $clog2(SAMPLES_PER_BEAT) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                            teq_mac_valid,
    input logic                                            teq_mac_first,
    input logic                                            teq_mac_last,
    input logic [SampleIndexWidth-1:0]                     teq_mac_sample,
    input logic [   TeqShiftWidth-1:0]                     teq_mac_shift,
    input logic [           MULTS-1:0][AfeSampleWidth-1:0] teq_mac_x,
    input logic [           MULTS-1:0][  TeqCoefWidth-1:0] teq_mac_coef,

    output logic                        mac_teq_valid,
    output logic [SampleIndexWidth-1:0] mac_teq_sample,
    output logic [     TeqOutWidth-1:0] mac_teq_result
);

  localparam int unsigned TreeLevels = $clog2(MULTS);
  localparam int unsigned ProductWidth = AfeSampleWidth + TeqCoefWidth;
  localparam int unsigned TreeWidth = ProductWidth + TreeLevels;
  localparam int unsigned SumWidth = ProductWidth + $clog2(TeqTapsMax);

  localparam logic signed [SumWidth-1:0] OutMax = SumWidth'((2 ** (TeqOutWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] OutMin = -SumWidth'(2 ** (TeqOutWidth - 1));

  typedef struct packed {
    logic                                valid;
    logic                                first;
    logic                                last;
    logic [SampleIndexWidth-1:0] sample;
    logic [TeqShiftWidth-1:0]            shift;
  } mac_ctrl_t;

  mac_ctrl_t                          ctrl_in;
  mac_ctrl_t                          operand_ctrl_q;
  logic signed [  AfeSampleWidth-1:0] operand_x_q       [MULTS];
  logic signed [    TeqCoefWidth-1:0] operand_coef_q    [MULTS];

  mac_ctrl_t                          accumulate_ctrl_q;
  logic signed [        SumWidth-1:0] accumulate_q;
  mac_ctrl_t                          round_ctrl_q;
  logic signed [          SumWidth:0] round_q;
  mac_ctrl_t                          shift_ctrl_q;
  logic signed [        SumWidth-1:0] shift_q;
  logic                               result_valid_q;
  logic        [SampleIndexWidth-1:0] result_sample_q;
  logic signed [     TeqOutWidth-1:0] result_q;

  mac_ctrl_t                          tree_ctrl;
  logic signed [       TreeWidth-1:0] tree_sum;

  assign ctrl_in = '{
          valid: teq_mac_valid,
          first: teq_mac_first,
          last: teq_mac_last,
          sample : teq_mac_sample,
          shift: teq_mac_shift
      };

  // Operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_ctrl_q <= '0;
    end else begin
      operand_ctrl_q <= ctrl_in;
    end
  end

  always_ff @(posedge clk) begin
    if (teq_mac_valid) begin
      for (int m = 0; m < MULTS; m++) begin
        operand_x_q[m]    <= teq_mac_x[m];
        operand_coef_q[m] <= teq_mac_coef[m];
      end
    end
  end

  // Products and adder tree
  // Level 0 holds the products. Each later level adds pairs and grows by one
  // bit, which keeps every sum exact.
  for (genvar level = 0; level <= TreeLevels; level++) begin : g_tree
    localparam int unsigned Count = MULTS >> level;
    localparam int unsigned Width = ProductWidth + level;

    mac_ctrl_t               ctrl_q;
    logic signed [Width-1:0] node_q [Count];

    if (level == 0) begin : g_products
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl_q <= '0;
        end else begin
          ctrl_q <= operand_ctrl_q;
        end
      end

      always_ff @(posedge clk) begin
        if (operand_ctrl_q.valid) begin
          for (int m = 0; m < Count; m++) begin
            node_q[m] <= operand_x_q[m] * operand_coef_q[m];
          end
        end
      end
    end else begin : g_sums
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl_q <= '0;
        end else begin
          ctrl_q <= g_tree[level-1].ctrl_q;
        end
      end

      always_ff @(posedge clk) begin
        if (g_tree[level-1].ctrl_q.valid) begin
          for (int k = 0; k < Count; k++) begin
            node_q[k] <= Width'(g_tree[level-1].node_q[2*k]) +
                Width'(g_tree[level-1].node_q[2*k+1]);
          end
        end
      end
    end
  end

  assign tree_ctrl = g_tree[TreeLevels].ctrl_q;
  assign tree_sum  = g_tree[TreeLevels].node_q[0];

  // Accumulator over the groups of one sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_ctrl_q <= '0;
    end else begin
      accumulate_ctrl_q <= tree_ctrl;
    end
  end

  // The accumulator keeps the carry out of its low half apart, and it enters
  // the upper half with the next group, so that the two halves add side by
  // side. One carry chain over 39 bits behind the first-group select left
  // too little margin on the clock. The rounding stage sees the sum with the
  // carry added.
  localparam int unsigned SplitLow = SumWidth / 2;

  logic                                accumulate_carry_q;
  logic signed [         SumWidth-1:0] accumulate;
  logic        [           SplitLow:0] accumulate_low;
  logic        [SumWidth-SplitLow-1:0] accumulate_high;
  logic signed [         SumWidth-1:0] accumulate_term;

  assign accumulate_term = SumWidth'(tree_sum);
  assign accumulate_low = {1'b0, tree_ctrl.first ? SplitLow'(0) : accumulate_q[SplitLow-1:0]} +
      {1'b0, accumulate_term[SplitLow-1:0]};
  assign accumulate_high = (tree_ctrl.first ? '0 : accumulate_q[SumWidth-1:SplitLow]) +
      accumulate_term[SumWidth-1:SplitLow] +
      (SumWidth - SplitLow)'(!tree_ctrl.first && accumulate_carry_q);
  assign accumulate = {
    accumulate_q[SumWidth-1:SplitLow] + accumulate_carry_q, accumulate_q[SplitLow-1:0]
  };

  always_ff @(posedge clk) begin
    if (tree_ctrl.valid) begin
      accumulate_q       <= {accumulate_high, accumulate_low[SplitLow-1:0]};
      accumulate_carry_q <= accumulate_low[SplitLow];
    end
  end

  // Rounding, half up. We shift by one bit less here and add the half as an
  // increment in the next stage, so that no full add follows the decode of
  // the shift. The extra top bit of round_q holds a shift of zero.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_ctrl_q <= '0;
    end else begin
      round_ctrl_q       <= accumulate_ctrl_q;
      round_ctrl_q.valid <= accumulate_ctrl_q.valid && accumulate_ctrl_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate_ctrl_q.valid && accumulate_ctrl_q.last) begin
      if (accumulate_ctrl_q.shift == '0) begin
        round_q <= (SumWidth + 1)'(accumulate) <<< 1;
      end else begin
        round_q <= (SumWidth + 1)'(accumulate) >>> (accumulate_ctrl_q.shift - 1'b1);
      end
    end
  end

  // Shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_ctrl_q <= '0;
    end else begin
      shift_ctrl_q <= round_ctrl_q;
    end
  end

  always_ff @(posedge clk) begin
    if (round_ctrl_q.valid) begin
      shift_q <= SumWidth'((round_q + $signed((SumWidth + 1)'(1))) >>> 1);
    end
  end

  // Saturation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q  <= 1'b0;
      result_sample_q <= '0;
    end else begin
      result_valid_q  <= shift_ctrl_q.valid;
      result_sample_q <= shift_ctrl_q.sample;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_ctrl_q.valid) begin
      if (shift_q > OutMax) begin
        result_q <= OutMax[TeqOutWidth-1:0];
      end else if (shift_q < OutMin) begin
        result_q <= OutMin[TeqOutWidth-1:0];
      end else begin
        result_q <= shift_q[TeqOutWidth-1:0];
      end
    end
  end

  // Group markers and the shift are spent by the last stage
  logic unused_shift_ctrl;
  assign unused_shift_ctrl = ^{shift_ctrl_q.first, shift_ctrl_q.last, shift_ctrl_q.shift};

  assign mac_teq_valid = result_valid_q;
  assign mac_teq_sample = result_sample_q;
  assign mac_teq_result = result_q;

endmodule
