// Goertzel engine of the pilot tracker
//
// Kept samples wait in a small queue, and each one issues a recursion step per
// pilot into a four-stage pipeline shared by all lines: state read, nine partial
// products, their carry-save sum, and the new state in a result register, whose
// top bits still wait for one carry. A step for a pilot whose previous step is
// still in flight waits, so the loop through the state is four cycles. The state
// tables take the result a cycle later, and a read in that cycle takes it from
// the result register. After the last kept sample of a symbol, four more
// operations through the same pipeline turn each pilot's two states into the
// real and imaginary bin.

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
  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned OpsPerSample = 6;
  localparam int unsigned Slots = OpsPerSample * SAMPLES_PER_BEAT;
  localparam int unsigned QueueFillWidth = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ProductWidth = StateWidth + CoefWidth;
  localparam int unsigned StepShift = CoefFracBits - 1;
  localparam int unsigned BinShift = CoefFracBits;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned ResultWidth = StateWidth + 2;
  localparam int unsigned PartWidth = 32;
  localparam int unsigned LowWidth = 46;
  localparam int unsigned LowKeep = LowWidth - StepShift;
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned SplitWidth = 20;
  localparam int unsigned UpperWidth = HighWidth - SplitWidth;
  localparam int unsigned TotalWidth = HighWidth + LowKeep;

  // Operand digits: three of the state by three of the coefficient
  localparam int unsigned StateDigit = 17;
  localparam int unsigned CoefDigit = 13;
  localparam int unsigned Parts = 9;
  localparam int unsigned DigitsMax = 3;
  localparam int unsigned Terms = Parts + 2;

  // Rounding half and the +1 that turns ~s2 into -s2
  localparam logic [SumWidth-1:0] StepConstant = SumWidth'(3) << (StepShift - 1);
  localparam logic [SumWidth-1:0] BinConstant = SumWidth'(3) << (BinShift - 1);

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic signed [ResultWidth-1:0] result_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [HighWidth-1:0] high_t;
  typedef logic [UpperWidth-1:0] upper_t;

  typedef struct packed {
    logic        valid;
    gz_op_e      op;
    logic        first;
    line_index_t line;
    logic        pilot;
  } op_tag_t;

  // Queue
  gz_entry_t                            head_entry;
  logic                                 head_valid;
  logic                                 head_pop;
  logic        [    QueueFillWidth-1:0] unused_queue_fill;

  // Slot selection
  logic        [             Slots-1:0] slot_wanted;
  logic        [             Slots-1:0] slot_done_q;
  logic        [             Slots-1:0] slot_left;
  logic        [             Slots-1:0] slot_pick;
  logic                                 slot_any;
  logic        [             Slots-1:0] slot_done_next;

  // Issue stage
  op_tag_t                              issue_tag;
  logic        [       TeqOutWidth-1:0] issue_value;
  logic                                 issue_first;
  logic                                 issue_hazard;
  logic                                 issue_fire;
  state_t                               issue_s1;
  state_t                               issue_s2;

  // Pilot states
  state_t                               state_s1_q        [NUM_LINES] [PilotsMax];
  state_t                               state_s2_q        [NUM_LINES] [PilotsMax];

  // Stage 1: operands. Each column of partial products has its own copy of the
  // state and each row its own copy of the coefficient, because one copy would
  // drive all nine products and miss the clock on fanout alone. The attribute
  // keeps synthesis from joining the copies again.
  op_tag_t                              mul_tag_s1;
  (* keep *)state_t                               mul_state_s1      [DigitsMax];
  (* keep *)coef_t                                mul_coef_s1       [DigitsMax];
  state_t                               mul_add_s1;
  state_t                               mul_sub_s1;

  // Stage 2: partial products
  op_tag_t                              sum_tag_s2;
  part_t                                sum_part_s2       [    Parts];
  state_t                               sum_add_s2;
  state_t                               sum_sub_s2;
  sum_t                                 sum_terms         [    Terms];
  sum_t        [                   1:0] sum_vector;
  logic        [            LowWidth:0] sum_low;

  // Stage 3: high part of the sum in carry-save form
  op_tag_t                              fin_tag_s3;
  high_t                                fin_high_sum_s3;
  high_t                                fin_high_carry_s3;
  logic                                 fin_low_carry_s3;
  logic        [           LowKeep-1:0] fin_low_bits_s3;
  logic        [          SplitWidth:0] fin_split;
  upper_t                               fin_upper;

  // Stage 4: result with its last carry apart
  op_tag_t                              back_tag_s4;
  upper_t                               back_upper_s4;
  logic                                 back_carry_s4;
  logic        [SplitWidth+LowKeep-1:0] back_lower_s4;
  logic signed [        TotalWidth-1:0] back_total;
  result_t                              back_result;
  logic                                 back_match;
  logic                                 unused_result_top;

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
      .fill     (unused_queue_fill)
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
    issue_tag = '0;
    issue_value = '0;
    issue_first = 1'b0;
    issue_tag.line = (NUM_LINES > 1) ? line_index_t'(head_entry.line) : '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_pick[slot]) begin
        issue_tag.valid = 1'b1;
        issue_value     = head_entry.sample[slot/OpsPerSample].value;
        issue_first     = head_entry.sample[slot/OpsPerSample].first;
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
    issue_tag.first = issue_first && (issue_tag.op == GzOpStep);
  end

  // Digits of the operands: unsigned below the top, signed at the top
  function automatic logic signed [StateDigit:0] state_digit(input state_t value, input int index);
    if (index < 2) begin
      return $signed({1'b0, value[index*StateDigit+:StateDigit]});
    end
    return (StateDigit + 1)'(value >>> (2 * StateDigit));
  endfunction

  function automatic logic signed [CoefDigit:0] coef_digit(input coef_t value, input int index);
    if (index < 2) begin
      return $signed({1'b0, value[index*CoefDigit+:CoefDigit]});
    end
    return (CoefDigit + 1)'(value >>> (2 * CoefDigit));
  endfunction

  // Full adders on three terms
  function automatic sum_t [1:0] full_add(input sum_t a, input sum_t b, input sum_t c);
    return {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) <<< 1};
  endfunction

  // Eleven terms to two, five levels deep
  function automatic sum_t [1:0] carry_save(input sum_t terms[Terms]);
    sum_t [1:0] level1 [3];
    sum_t [1:0] level2 [2];
    sum_t [1:0] level3 [2];
    sum_t [1:0] level4;
    level1[0] = full_add(terms[0], terms[1], terms[2]);
    level1[1] = full_add(terms[3], terms[4], terms[5]);
    level1[2] = full_add(terms[6], terms[7], terms[8]);
    level2[0] = full_add(level1[0][0], level1[0][1], level1[1][0]);
    level2[1] = full_add(level1[1][1], level1[2][0], level1[2][1]);
    level3[0] = full_add(level2[0][0], level2[0][1], level2[1][0]);
    level3[1] = full_add(level2[1][1], terms[9], terms[10]);
    level4 = full_add(level3[0][0], level3[0][1], level3[1][0]);
    return full_add(level4[0], level4[1], level3[1][1]);
  endfunction

  // A state still being updated must not be read
  function automatic logic writes_state(input logic stage_valid, input gz_op_e stage_op,
                                        input line_index_t stage_line, input logic stage_pilot,
                                        input line_index_t line, input logic pilot);
    return stage_valid && (stage_op == GzOpStep) && (stage_line == line) && (stage_pilot == pilot);
  endfunction

  assign issue_hazard = writes_state(
      mul_tag_s1.valid,
      mul_tag_s1.op,
      mul_tag_s1.line,
      mul_tag_s1.pilot,
      issue_tag.line,
      issue_tag.pilot
  ) || writes_state(
      sum_tag_s2.valid,
      sum_tag_s2.op,
      sum_tag_s2.line,
      sum_tag_s2.pilot,
      issue_tag.line,
      issue_tag.pilot
  ) || writes_state(
      fin_tag_s3.valid,
      fin_tag_s3.op,
      fin_tag_s3.line,
      fin_tag_s3.pilot,
      issue_tag.line,
      issue_tag.pilot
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
  assign back_match = back_tag_s4.valid && (back_tag_s4.op == GzOpStep) &&
      (back_tag_s4.line == issue_tag.line) && (back_tag_s4.pilot == issue_tag.pilot);

  always_comb begin
    if (back_match) begin
      issue_s1 = state_t'(back_total);
      issue_s2 = back_tag_s4.first ? '0 : state_s1_q[issue_tag.line&LineMask][issue_tag.pilot];
    end else begin
      issue_s1 = state_s1_q[issue_tag.line&LineMask][issue_tag.pilot];
      issue_s2 = state_s2_q[issue_tag.line&LineMask][issue_tag.pilot];
    end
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
      for (int copy = 0; copy < DigitsMax; copy++) begin
        mul_state_s1[copy] <= issue_s1;
        mul_coef_s1[copy] <= (issue_tag.op == GzOpBinImag) ?
            coef_sin[issue_tag.line&LineMask][issue_tag.pilot] :
            coef_cos[issue_tag.line&LineMask][issue_tag.pilot];
      end
      mul_add_s1 <= (issue_tag.op == GzOpStep) ? state_t'($signed(issue_value)) : '0;
      mul_sub_s1 <= (issue_tag.op == GzOpBinImag) ? '0 : issue_s2;
    end
  end

  // Stage 2: one multiply deep, at natural widths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_tag_s2 <= '0;
    end else begin
      sum_tag_s2 <= mul_tag_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_tag_s1.valid) begin
      for (int i = 0; i < DigitsMax; i++) begin
        for (int j = 0; j < DigitsMax; j++) begin
          if (i < 2 && j < 2) begin
            sum_part_s2[3*i+j] <= part_t'(mul_state_s1[j][i*StateDigit+:StateDigit] *
                                          mul_coef_s1[i][j*CoefDigit+:CoefDigit]);
          end else begin
            sum_part_s2[3*i+j] <= state_digit(mul_state_s1[j], i) * coef_digit(mul_coef_s1[i], j);
          end
        end
      end
      sum_add_s2 <= mul_add_s1;
      sum_sub_s2 <= mul_sub_s1;
    end
  end

  // Stage 3: the input and the older state join the product sum above the
  // rounding point, so that the last stage needs one add. The older state goes
  // in inverted, and its +1 and the rounding half fill the top of the lowest
  // partial product, which is an unsigned 30-bit value and zero from bit 30 up.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        sum_terms[3*i+j] = sum_t'(sum_part_s2[3*i+j]) <<< (i * StateDigit + j * CoefDigit);
      end
    end
    if (sum_tag_s2.op == GzOpStep) begin
      sum_terms[0]       = sum_terms[0] | StepConstant;
      sum_terms[Parts]   = sum_t'(sum_add_s2) <<< StepShift;
      sum_terms[Parts+1] = ~sum_t'(sum_sub_s2) <<< StepShift;
    end else begin
      sum_terms[0]       = sum_terms[0] | BinConstant;
      sum_terms[Parts]   = sum_t'(sum_add_s2) <<< BinShift;
      sum_terms[Parts+1] = ~sum_t'(sum_sub_s2) <<< BinShift;
    end
    sum_vector = carry_save(sum_terms);
    sum_low = {1'b0, sum_vector[0][LowWidth-1:0]} + {1'b0, sum_vector[1][LowWidth-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_tag_s3 <= '0;
    end else begin
      fin_tag_s3 <= sum_tag_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_tag_s2.valid) begin
      fin_high_sum_s3   <= high_t'(sum_vector[0] >>> LowWidth);
      fin_high_carry_s3 <= high_t'(sum_vector[1] >>> LowWidth);
      fin_low_carry_s3  <= sum_low[LowWidth];
      fin_low_bits_s3   <= sum_low[LowWidth-1:StepShift];
    end
  end

  // Stage 4: the high part in two pieces side by side, the upper one without
  // the carry of the lower one. Ending one carry chain across all 44 bits here
  // missed the clock.
  assign fin_split = {1'b0, fin_high_sum_s3[SplitWidth-1:0]} +
      {1'b0, fin_high_carry_s3[SplitWidth-1:0]} + (SplitWidth + 1)'(fin_low_carry_s3);
  assign fin_upper = upper_t'(fin_high_sum_s3[HighWidth-1:SplitWidth]) +
      upper_t'(fin_high_carry_s3[HighWidth-1:SplitWidth]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_tag_s4 <= '0;
    end else begin
      back_tag_s4 <= fin_tag_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (fin_tag_s3.valid) begin
      back_upper_s4 <= fin_upper;
      back_carry_s4 <= fin_split[SplitWidth];
      back_lower_s4 <= {fin_split[SplitWidth-1:0], fin_low_bits_s3};
    end
  end

  // New state, or the bin one bit further down
  assign back_total = {back_upper_s4 + upper_t'(back_carry_s4), back_lower_s4};
  assign back_result = (back_tag_s4.op == GzOpStep) ? result_t'(back_total) :
      result_t'(back_total >>> (BinShift - StepShift));

  // The result bits above a bin only show an overflow to the bound checker
  assign unused_result_top = ^back_result[ResultWidth-1:BinWidth];

  // State tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) begin
          state_s1_q[line][pilot] <= '0;
          state_s2_q[line][pilot] <= '0;
        end
      end
    end else if (back_tag_s4.valid && (back_tag_s4.op == GzOpStep)) begin
      state_s1_q[back_tag_s4.line&LineMask][back_tag_s4.pilot] <= state_t'(back_total);
      state_s2_q[back_tag_s4.line&LineMask][back_tag_s4.pilot] <=
          back_tag_s4.first ? '0 : state_s1_q[back_tag_s4.line&LineMask][back_tag_s4.pilot];
    end
  end

  // Bins leave from the result register
  assign bin_valid = back_tag_s4.valid && (back_tag_s4.op != GzOpStep);
  assign bin_line  = LineWidth'(back_tag_s4.line);
  assign bin_pilot = back_tag_s4.pilot;
  assign bin_imag  = (back_tag_s4.op == GzOpBinImag);
  assign bin_value = bin_t'(back_result);

endmodule
