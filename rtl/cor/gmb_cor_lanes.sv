// Correlator lanes: products, rounding shift and saturating accumulators
//
// Each lane group multiplies one item per cycle, shifts the products right
// with rounding, and adds them into the line's 48-bit accumulators. The first
// record of a pass loads the accumulators instead of adding, so a pass needs
// no separate clear. A pass end marker follows the last products down the
// pipeline and hands the accumulators to the write-back.

module gmb_cor_lanes
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
#(
    parameter  int unsigned NUM_LINES = 1,
    parameter  int unsigned LANES     = 8,
    localparam int unsigned Groups    = LANES / CorLanesPerGroup
) (
    input logic clk,
    input logic rst_n,

    input logic        [Groups-1:0] issue_item_valid,
    input cor_item_t   [Groups-1:0] issue_item,
    input logic                     issue_marker_valid,
    input cor_marker_t              issue_marker,

    input logic [NUM_LINES-1:0][CorJobIdWidth-1:0] seq_line_job,

    // Pass end toward the write-back, and its accumulator read port
    output logic                           lanes_mem_marker_valid,
    output cor_marker_t                    lanes_mem_marker,
    input  logic        [   LineWidth-1:0] mem_lanes_line,
    input  logic        [ CorLagWidth-1:0] mem_lanes_lag,
    output logic signed [CorWordWidth-1:0] lanes_mem_acc,

    output logic [NUM_LINES-1:0] lanes_line_saturated
);

  localparam int unsigned SumWidth = CorWordWidth + 1;
  localparam logic signed [CorWordWidth-1:0] AccMax = {1'b0, {(CorWordWidth - 1) {1'b1}}};
  localparam logic signed [CorWordWidth-1:0] AccMin = {1'b1, {(CorWordWidth - 1) {1'b0}}};

  typedef struct packed {
    logic [LineWidth-1:0]        line;
    logic [CorJobIdWidth-1:0]    job;
    logic [CorItemWidth-1:0]     item;
    logic                        first;
    logic [CorShiftWidth-1:0]    shift;
    logic [CorLanesPerGroup-1:0] enable;
  } lane_ctl_t;

  logic signed [CorWordWidth-1:0] acc_q[NUM_LINES][CorLags];

  logic [Groups-1:0] product_valid_q;
  lane_ctl_t [Groups-1:0] product_ctl_q;
  logic [Groups-1:0][CorLanesPerGroup-1:0][CorProductWidth-1:0] product_q;

  logic [Groups-1:0] shifted_valid_q;
  lane_ctl_t [Groups-1:0] shifted_ctl_q;
  logic [Groups-1:0][CorLanesPerGroup-1:0][CorProductWidth-1:0] shifted_q;

  logic [Groups-1:0] add_valid_q;
  lane_ctl_t [Groups-1:0] add_ctl_q;
  logic [Groups-1:0][CorLanesPerGroup-1:0][CorProductWidth-1:0] add_value_q;
  logic [Groups-1:0][CorLanesPerGroup-1:0][CorWordWidth-1:0] add_acc_q;
  logic [Groups-1:0][CorLanesPerGroup-1:0][CorWordWidth-1:0] shifted_acc;

  logic [Groups-1:0][CorLanesPerGroup-1:0][CorWordWidth-1:0] add_result;
  logic [Groups-1:0][CorLanesPerGroup-1:0] add_clamped;
  logic [Groups-1:0][LineWidth-1:0] shifted_line;
  logic [Groups-1:0][CorItemWidth-1:0] shifted_item;
  logic [Groups-1:0][LineWidth-1:0] add_line;
  logic [Groups-1:0][CorItemWidth-1:0] add_item;
  logic [Groups-1:0] add_first;

  logic marker_valid_q[CorLanePipeDepth];
  cor_marker_t marker_q[CorLanePipeDepth];

  function automatic logic [CorProductWidth-1:0] round_shift(
      input logic [CorProductWidth-1:0] value, input logic [CorShiftWidth-1:0] shift);
    logic signed [CorProductWidth-1:0] rounded;
    rounded = signed'(value);
    if (shift != '0) begin
      rounded = rounded + (CorProductWidth'(1) << (shift - 1'b1));
    end
    return rounded >>> shift;
  endfunction

  for (genvar group = 0; group < Groups; group++) begin : g_group

    // Products
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        product_valid_q[group] <= 1'b0;
      end else begin
        product_valid_q[group] <= issue_item_valid[group];
      end
    end

    always_ff @(posedge clk) begin
      if (issue_item_valid[group]) begin
        product_ctl_q[group] <= '{
            line: issue_item[group].line,
            job: issue_item[group].job,
            item: issue_item[group].item,
            first: issue_item[group].first,
            shift: issue_item[group].shift,
            enable: issue_item[group].enable
        };
        for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
          product_q[group][lane] <= CorProductWidth'(signed'(issue_item[group].current) *
                                                    signed'(issue_item[group].window[lane]));
        end
      end
    end

    // Rounding shift, disabled lanes give zero
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shifted_valid_q[group] <= 1'b0;
      end else begin
        shifted_valid_q[group] <= product_valid_q[group];
      end
    end

    always_ff @(posedge clk) begin
      if (product_valid_q[group]) begin
        shifted_ctl_q[group] <= product_ctl_q[group];
        for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
          shifted_q[group][lane] <= product_ctl_q[group].enable[lane] ?
              round_shift(product_q[group][lane], product_ctl_q[group].shift) : '0;
        end
      end
    end

    assign shifted_line[group] = shifted_ctl_q[group].line;
    assign shifted_item[group] = shifted_ctl_q[group].item;
    assign add_line[group] = add_ctl_q[group].line;
    assign add_item[group] = add_ctl_q[group].item;
    assign add_first[group] = add_ctl_q[group].first;

    // Accumulator read
    // The same accumulator is never touched by items two cycles apart, so the
    // value read here cannot be one that the add stage is still writing.
    always_comb begin
      shifted_acc[group] = '0;
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int item = 0; item < CorItemsPerSample; item++) begin
          for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
            shifted_acc[group][lane] = shifted_acc[group][lane] |
                ({CorWordWidth{(shifted_line[group] == LineWidth'(line)) &&
                  (shifted_item[group] == CorItemWidth'(item))}} &
                 acc_q[line][item*CorLanesPerGroup+lane]);
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        add_valid_q[group] <= 1'b0;
      end else begin
        add_valid_q[group] <= shifted_valid_q[group];
      end
    end

    always_ff @(posedge clk) begin
      if (shifted_valid_q[group]) begin
        add_ctl_q[group]   <= shifted_ctl_q[group];
        add_value_q[group] <= shifted_q[group];
        add_acc_q[group]   <= shifted_acc[group];
      end
    end

    // Saturating add
    always_comb begin
      for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
        logic signed [SumWidth-1:0] sum;
        sum = SumWidth'(signed'(add_value_q[group][lane]));
        if (!add_first[group]) begin
          sum = sum + SumWidth'(signed'(add_acc_q[group][lane]));
        end
        add_clamped[group][lane] = (sum > SumWidth'(AccMax)) || (sum < SumWidth'(AccMin));
        if (sum > SumWidth'(AccMax)) begin
          add_result[group][lane] = AccMax;
        end else if (sum < SumWidth'(AccMin)) begin
          add_result[group][lane] = AccMin;
        end else begin
          add_result[group][lane] = CorWordWidth'(sum);
        end
      end
    end
  end

  // Accumulators
  // Two lane groups never hold the same line and item in one cycle.
  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int item = 0; item < CorItemsPerSample; item++) begin
          if (add_valid_q[group] && (add_line[group] == LineWidth'(line)) &&
              (add_item[group] == CorItemWidth'(item))) begin
            for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
              acc_q[line][item*CorLanesPerGroup+lane] <= add_result[group][lane];
            end
          end
        end
      end
    end
  end

  // Saturation of the current job
  always_comb begin
    lanes_line_saturated = '0;
    for (int group = 0; group < Groups; group++) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (add_valid_q[group] && (add_line[group] == LineWidth'(line)) &&
            (add_ctl_q[group].job == seq_line_job[line]) && |add_clamped[group]) begin
          lanes_line_saturated[line] = 1'b1;
        end
      end
    end
  end

  // Pass end markers, level with the add stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CorLanePipeDepth; stage++) begin
        marker_valid_q[stage] <= 1'b0;
      end
    end else begin
      marker_valid_q[0] <= issue_marker_valid;
      for (int stage = 1; stage < CorLanePipeDepth; stage++) begin
        marker_valid_q[stage] <= marker_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    marker_q[0] <= issue_marker;
    for (int stage = 1; stage < CorLanePipeDepth; stage++) begin
      marker_q[stage] <= marker_q[stage-1];
    end
  end

  assign lanes_mem_marker_valid = marker_valid_q[CorLanePipeDepth-1];
  assign lanes_mem_marker = marker_q[CorLanePipeDepth-1];

  // Accumulator read port of the write-back
  always_comb begin
    lanes_mem_acc = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int lag = 0; lag < CorLags; lag++) begin
        lanes_mem_acc = lanes_mem_acc |
            ({CorWordWidth{(mem_lanes_line == LineWidth'(line)) &&
              (mem_lanes_lag == CorLagWidth'(lag))}} & acc_q[line][lag]);
      end
    end
  end

endmodule
