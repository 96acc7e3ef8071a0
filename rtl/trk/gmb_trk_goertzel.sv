// Goertzel engine of the pilot tracker
//
// Kept samples wait in a small queue, and each one issues a recursion step per
// pilot into a four-stage pipeline shared by all lines: state read, six partial
// products, their sum, and the new state. A step for a pilot whose previous
// step is still in flight waits, so the loop through the state is four cycles.
// After the last kept sample of a symbol, four more operations through the same
// pipeline turn each pilot's two states into the real and imaginary bin.

module gmb_trk_goertzel
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned QUEUE_DEPTH      = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic      gz_valid,
    input  gz_entry_t gz_entry,
    output logic      gz_ready,

    input coef_t [NUM_LINES-1:0][PilotsMax-1:0] coef_cos,
    input coef_t [NUM_LINES-1:0][PilotsMax-1:0] coef_sin,

    output logic                 bin_valid,
    output logic [LineWidth-1:0] bin_line,
    output logic                 bin_pilot,
    output logic                 bin_imag,
    output bin_t                 bin_value
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;
  localparam int unsigned OpsPerSample = 6;
  localparam int unsigned Slots = OpsPerSample * SAMPLES_PER_BEAT;
  localparam int unsigned QueueFillWidth = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ProductWidth = StateWidth + CoefWidth;
  localparam int unsigned StepShift = CoefFracBits - 1;
  localparam int unsigned BinShift = CoefFracBits;
  localparam int unsigned ResultWidth = StateWidth + 2;

  // Operand split for the partial products
  localparam int unsigned StateLowWidth = 17;
  localparam int unsigned StateMidWidth = 17;
  localparam int unsigned CoefLowWidth = 19;
  localparam int unsigned StateMidShift = StateLowWidth;
  localparam int unsigned StateHighShift = StateLowWidth + StateMidWidth;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ResultWidth-1:0] result_t;

  typedef struct packed {
    logic        valid;
    gz_op_e      op;
    logic        first;
    line_index_t line;
    logic        pilot;
  } op_tag_t;

  // Queue
  gz_entry_t                       head_entry;
  logic                            head_valid;
  logic                            head_pop;
  logic       [QueueFillWidth-1:0] queue_fill;

  // Slot selection
  logic       [         Slots-1:0] slot_wanted;
  logic       [         Slots-1:0] slot_done_q;
  logic       [         Slots-1:0] slot_left;
  logic       [         Slots-1:0] slot_pick;
  logic                            slot_any;
  logic       [         Slots-1:0] slot_done_next;

  // Issue stage
  op_tag_t                         issue_tag;
  gz_sample_t                      issue_sample;
  logic                            issue_hazard;
  logic                            issue_fire;
  state_t                          issue_s1;
  state_t                          issue_s2;

  // Pilot states
  state_t                          state_s1_q     [NUM_LINES] [PilotsMax];
  state_t                          state_s2_q     [NUM_LINES] [PilotsMax];

  // Stage 1: operands
  op_tag_t                         mul_tag_s1;
  state_t                          mul_state_s1;
  coef_t                           mul_coef_s1;
  state_t                          mul_add_s1;
  state_t                          mul_sub_s1;

  // Stage 2: partial products
  op_tag_t                         sum_tag_s2;
  product_t                        sum_part_s2    [        6];
  state_t                          sum_add_s2;
  state_t                          sum_sub_s2;

  // Stage 3: product
  op_tag_t                         fin_tag_s3;
  product_t                        fin_product_s3;
  state_t                          fin_add_s3;
  state_t                          fin_sub_s3;
  result_t                         fin_result;

  gmb_fifo #(
      .WIDTH($bits(gz_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (gz_valid),
      .in_ready (gz_ready),
      .in_data  (gz_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_entry),
      .fill     (queue_fill)
  );

  // Operations the head entry needs, in issue order
  always_comb begin
    slot_wanted = '0;
    for (int j = 0; j < SAMPLES_PER_BEAT; j++) begin
      if (head_valid && head_entry.sample[j].kept) begin
        slot_wanted[j*OpsPerSample+0] = 1'b1;
        slot_wanted[j*OpsPerSample+1] = 1'b1;
        if (head_entry.sample[j].last) begin
          slot_wanted[j*OpsPerSample+2+:4] = 4'b1111;
        end
      end
    end
  end

  assign slot_left = slot_wanted & ~slot_done_q;
  assign slot_any  = |slot_left;
  assign slot_pick = slot_left & (~slot_left + 1'b1);

  // Decode the picked slot
  always_comb begin
    issue_tag    = '0;
    issue_sample = '0;
    issue_tag.line = (NUM_LINES > 1) ? line_index_t'(head_entry.line) : '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_pick[slot]) begin
        issue_tag.valid = 1'b1;
        issue_sample    = head_entry.sample[slot/OpsPerSample];
        unique case (slot % OpsPerSample)
          0: begin
            issue_tag.op    = GzOpStep;
            issue_tag.pilot = 1'b0;
          end
          1: begin
            issue_tag.op    = GzOpStep;
            issue_tag.pilot = 1'b1;
          end
          2: begin
            issue_tag.op    = GzOpBinReal;
            issue_tag.pilot = 1'b0;
          end
          3: begin
            issue_tag.op    = GzOpBinImag;
            issue_tag.pilot = 1'b0;
          end
          4: begin
            issue_tag.op    = GzOpBinReal;
            issue_tag.pilot = 1'b1;
          end
          default: begin
            issue_tag.op    = GzOpBinImag;
            issue_tag.pilot = 1'b1;
          end
        endcase
      end
    end
    issue_tag.first = issue_sample.first && (issue_tag.op == GzOpStep);
  end

  // A state still being updated must not be read
  function automatic logic writes_state(op_tag_t stage, op_tag_t reader);
    return stage.valid && (stage.op == GzOpStep) && (stage.line == reader.line) &&
        (stage.pilot == reader.pilot);
  endfunction

  assign issue_hazard = writes_state(
      mul_tag_s1, issue_tag
  ) || writes_state(
      sum_tag_s2, issue_tag
  ) || writes_state(
      fin_tag_s3, issue_tag
  );
  assign issue_fire = slot_any && !issue_hazard;

  assign slot_done_next = slot_done_q | (issue_fire ? slot_pick : '0);
  assign head_pop = head_valid && ((slot_wanted & ~slot_done_next) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q <= '0;
    end else if (head_pop) begin
      slot_done_q <= '0;
    end else if (issue_fire) begin
      slot_done_q <= slot_done_next;
    end
  end

  // Read the states, zero at the start of a symbol
  always_comb begin
    issue_s1 = state_s1_q[issue_tag.line][issue_tag.pilot];
    issue_s2 = state_s2_q[issue_tag.line][issue_tag.pilot];
    if (issue_tag.first) begin
      issue_s1 = '0;
      issue_s2 = '0;
    end
  end

  // Stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_tag_s1 <= '0;
    end else begin
      mul_tag_s1 <= issue_tag;
      mul_tag_s1.valid <= issue_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      mul_state_s1 <= issue_s1;
      mul_coef_s1 <= (issue_tag.op == GzOpBinImag) ? coef_sin[issue_tag.line][issue_tag.pilot] :
          coef_cos[issue_tag.line][issue_tag.pilot];
      mul_add_s1 <= (issue_tag.op == GzOpStep) ? state_t'($signed(issue_sample.value)) : '0;
      mul_sub_s1 <= (issue_tag.op == GzOpBinImag) ? '0 : issue_s2;
    end
  end

  // Stage 2: one multiply deep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_tag_s2 <= '0;
    end else begin
      sum_tag_s2 <= mul_tag_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_tag_s1.valid) begin
      sum_part_s2[0] <= product_t'($signed(
          mul_state_s1[StateWidth-1:StateHighShift]
      ) * $signed(
          mul_coef_s1[CoefWidth-1:CoefLowWidth]
      )) <<< (StateHighShift + CoefLowWidth);
      sum_part_s2[1] <= product_t'($signed(
          mul_state_s1[StateWidth-1:StateHighShift]
      ) * $signed(
          {1'b0, mul_coef_s1[CoefLowWidth-1:0]}
      )) <<< StateHighShift;
      sum_part_s2[2] <= product_t'($signed(
          {1'b0, mul_state_s1[StateHighShift-1:StateMidShift]}
      ) * $signed(
          mul_coef_s1[CoefWidth-1:CoefLowWidth]
      )) <<< (StateMidShift + CoefLowWidth);
      sum_part_s2[3] <= product_t'($signed(
          {1'b0, mul_state_s1[StateHighShift-1:StateMidShift]}
      ) * $signed(
          {1'b0, mul_coef_s1[CoefLowWidth-1:0]}
      )) <<< StateMidShift;
      sum_part_s2[4] <= product_t'($signed(
          {1'b0, mul_state_s1[StateMidShift-1:0]}
      ) * $signed(
          mul_coef_s1[CoefWidth-1:CoefLowWidth]
      )) <<< CoefLowWidth;
      sum_part_s2[5] <= product_t'($signed(
          {1'b0, mul_state_s1[StateMidShift-1:0]}
      ) * $signed(
          {1'b0, mul_coef_s1[CoefLowWidth-1:0]}
      ));
      sum_add_s2 <= mul_add_s1;
      sum_sub_s2 <= mul_sub_s1;
    end
  end

  // Stage 3: sum with the rounding constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_tag_s3 <= '0;
    end else begin
      fin_tag_s3 <= sum_tag_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_tag_s2.valid) begin
      fin_product_s3 <= sum_part_s2[0] + sum_part_s2[1] + sum_part_s2[2] + sum_part_s2[3] +
          sum_part_s2[4] + sum_part_s2[5] +
          ((sum_tag_s2.op == GzOpStep) ? product_t'(1) <<< (StepShift - 1) :
                                         product_t'(1) <<< (BinShift - 1));
      fin_add_s3 <= sum_add_s2;
      fin_sub_s3 <= sum_sub_s2;
    end
  end

  // Stage 4: new state or bin
  assign fin_result = result_t'(fin_add_s3) - result_t'(fin_sub_s3) +
      ((fin_tag_s3.op == GzOpStep) ? result_t'(fin_product_s3 >>> StepShift) :
                                     result_t'(fin_product_s3 >>> BinShift));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          state_s1_q[line][pilot] <= '0;
          state_s2_q[line][pilot] <= '0;
        end
      end
    end else if (fin_tag_s3.valid && (fin_tag_s3.op == GzOpStep)) begin
      state_s1_q[fin_tag_s3.line][fin_tag_s3.pilot] <= state_t'(fin_result);
      state_s2_q[fin_tag_s3.line][fin_tag_s3.pilot] <=
          fin_tag_s3.first ? '0 : state_s1_q[fin_tag_s3.line][fin_tag_s3.pilot];
    end
  end

  // Bins leave from the last stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_valid <= 1'b0;
    end else begin
      bin_valid <= fin_tag_s3.valid && (fin_tag_s3.op != GzOpStep);
    end
  end

  always_ff @(posedge clk) begin
    if (fin_tag_s3.valid && (fin_tag_s3.op != GzOpStep)) begin
      bin_line  <= LineWidth'(fin_tag_s3.line);
      bin_pilot <= fin_tag_s3.pilot;
      bin_imag  <= (fin_tag_s3.op == GzOpBinImag);
      bin_value <= bin_t'(fin_result);
    end
  end

endmodule
