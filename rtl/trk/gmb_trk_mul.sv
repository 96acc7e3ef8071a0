// Wide signed multiply with rounding shift, rs(a x b, shift), on one 17 x 17
// multiplier. Partial products are taken column by column, and each finished
// column of 16 bits leaves the accumulator so that no add is wider than 38 bits.

module gmb_trk_mul #(
    parameter int unsigned A_WIDTH = 42,
    parameter int unsigned B_WIDTH = 32,
    parameter int unsigned RESULT_WIDTH = 64,
    localparam int unsigned ShiftWidth = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                         start,
    input logic signed [   A_WIDTH-1:0] a,
    input logic signed [   B_WIDTH-1:0] b,
    input logic        [ShiftWidth-1:0] shift,

    output logic                           done,
    output logic signed [RESULT_WIDTH-1:0] result
);

  localparam int unsigned Digit = 16;
  localparam int unsigned OperandWidth = Digit + 1;
  localparam int unsigned PartWidth = 2 * OperandWidth;
  localparam int unsigned AccWidth = PartWidth + 4;
  localparam int unsigned Columns = 4;
  localparam int unsigned LowWidth = Digit * (Columns - 1);
  localparam int unsigned FullWidth = LowWidth + AccWidth;
  localparam int unsigned Parts = 6;
  localparam int unsigned PartIndexWidth = 3;
  localparam int unsigned ColumnWidth = 2;
  localparam int unsigned OperandCopies = 2;
  localparam int unsigned SplitWidth = Digit / 2;
  localparam int unsigned AccHalf = AccWidth / 2;

  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  logic signed [A_WIDTH-1:0] a_q;
  logic signed [B_WIDTH-1:0] b_q;
  logic [ShiftWidth-1:0] shift_q;

  logic issue_busy_q;
  logic [PartIndexWidth-1:0] issue_part_q;
  operand_t issue_a;
  operand_t issue_b;
  logic [ColumnWidth-1:0] issue_column;

  // Each copy of the A digit feeds half of the partial products, because one
  // flop driving the whole multiplier missed the clock on its fanout. The
  // attribute keeps synthesis from joining the copies again.
  logic operand_valid_q;
  logic operand_last_q;
  (* keep *) operand_t operand_a_q[OperandCopies];
  operand_t operand_b_q;
  part_t part_low;
  part_t part_high;
  logic [ColumnWidth-1:0] operand_column_q;
  logic operand_new_column_q;
  (* keep *) logic part_new_column_q[OperandCopies];
  logic part_round;

  logic part_valid_q;
  part_t part_q;
  logic [ColumnWidth-1:0] part_column_q;
  logic part_last_q;

  logic [ColumnWidth-1:0] round_column;
  logic [Digit-1:0] round_bit;
  logic [ColumnWidth-1:0] round_column_q;
  logic [Digit-1:0] round_bit_q;
  part_t round_add;

  acc_t acc_q;
  acc_t acc_same;
  acc_t acc_next;
  logic [ColumnWidth-1:0] acc_column_q;
  logic [LowWidth-1:0] acc_low_q;
  logic acc_done_q;
  logic [FullWidth-1:0] acc_full;

  // Digit of one operand: unsigned below the top, signed at the top
  function automatic operand_t a_digit(input logic signed [A_WIDTH-1:0] value, input int index);
    if (index < 2) begin
      return operand_t'({1'b0, value[index*Digit+:Digit]});
    end
    return operand_t'(value >>> (2 * Digit));
  endfunction

  function automatic operand_t b_digit(input logic signed [B_WIDTH-1:0] value, input int index);
    if (index < 1) begin
      return operand_t'({1'b0, value[Digit-1:0]});
    end
    return operand_t'(value >>> Digit);
  endfunction

  // Operands and issue order, column by column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_busy_q <= 1'b0;
      issue_part_q <= '0;
    end else if (start) begin
      issue_busy_q <= 1'b1;
      issue_part_q <= '0;
    end else if (issue_busy_q) begin
      issue_part_q <= issue_part_q + 1'b1;
      issue_busy_q <= (issue_part_q != PartIndexWidth'(Parts - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_q     <= a;
      b_q     <= b;
      shift_q <= shift;
    end
  end

  always_comb begin
    unique case (issue_part_q)
      3'd0: begin
        issue_a = a_digit(a_q, 0);
        issue_b = b_digit(b_q, 0);
        issue_column = 2'd0;
      end
      3'd1: begin
        issue_a = a_digit(a_q, 1);
        issue_b = b_digit(b_q, 0);
        issue_column = 2'd1;
      end
      3'd2: begin
        issue_a = a_digit(a_q, 0);
        issue_b = b_digit(b_q, 1);
        issue_column = 2'd1;
      end
      3'd3: begin
        issue_a = a_digit(a_q, 2);
        issue_b = b_digit(b_q, 0);
        issue_column = 2'd2;
      end
      3'd4: begin
        issue_a = a_digit(a_q, 1);
        issue_b = b_digit(b_q, 1);
        issue_column = 2'd2;
      end
      default: begin
        issue_a = a_digit(a_q, 2);
        issue_b = b_digit(b_q, 1);
        issue_column = 2'd3;
      end
    endcase
  end

  // Digits settle in a stage of their own, then one multiply per stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      operand_last_q  <= 1'b0;
      part_valid_q    <= 1'b0;
      part_last_q     <= 1'b0;
    end else begin
      operand_valid_q <= issue_busy_q;
      operand_last_q  <= issue_busy_q && (issue_part_q == PartIndexWidth'(Parts - 1));
      part_valid_q    <= operand_valid_q;
      part_last_q     <= operand_valid_q && operand_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_busy_q) begin
      for (int copy = 0; copy < OperandCopies; copy++) begin
        operand_a_q[copy] <= issue_a;
      end
      operand_b_q <= issue_b;
      operand_column_q <= issue_column;
      operand_new_column_q <= (issue_part_q == 3'd1) || (issue_part_q == 3'd3) ||
          (issue_part_q == 3'd5);
    end
    if (operand_valid_q) begin
      part_q <= part_low + (part_high <<< SplitWidth) + round_add;
      part_column_q <= operand_column_q;
      for (int copy = 0; copy < OperandCopies; copy++) begin
        part_new_column_q[copy] <= operand_new_column_q;
      end
    end
  end

  // Product in two halves of the B digit
  assign part_low  = part_t'(operand_a_q[0] * $signed({1'b0, operand_b_q[SplitWidth-1:0]}));
  assign part_high = part_t'(operand_a_q[1] * $signed(operand_b_q[OperandWidth-1:SplitWidth]));

  // Rounding constant 2^(shift-1) joins its own column
  always_comb begin
    round_column = '0;
    round_bit    = '0;
    if (shift_q != '0) begin
      for (int column = 0; column < Columns; column++) begin
        if ((int'(shift_q) - 1 >= column * Digit) && (int'(shift_q) - 1 < (column + 1) * Digit)) begin
          round_column = ColumnWidth'(column);
          round_bit    = Digit'(1) << (int'(shift_q) - 1 - column * Digit);
        end
      end
    end
  end

  // Decoded well before the first product arrives
  always_ff @(posedge clk) begin
    round_column_q <= round_column;
    round_bit_q    <= round_bit;
  end

  // The rounding constant joins the partial product of its column, so that
  // the accumulator adds two terms, not three
  assign part_round = (round_column_q == operand_column_q) &&
      (operand_new_column_q || (operand_column_q == '0));
  assign round_add = part_round ? part_t'({1'b0, round_bit_q}) : part_t'(0);

  // Accumulate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= part_valid_q && part_last_q;
    end
  end

  // A new column first retires the low digit. Both sums are formed and the
  // column flag picks one at the end, so that the flag's fanout overlaps the
  // carry chain. Each copy of the flag picks half of the result.
  assign acc_same = acc_q + acc_t'(part_q);
  assign acc_next = (acc_q >>> Digit) + acc_t'(part_q);

  always_ff @(posedge clk) begin
    if (start) begin
      acc_q        <= '0;
      acc_column_q <= '0;
      acc_low_q    <= '0;
    end else if (part_valid_q) begin
      if (part_new_column_q[0]) begin
        acc_low_q[acc_column_q*Digit+:Digit] <= acc_q[Digit-1:0];
      end
      acc_q[AccHalf-1:0] <= part_new_column_q[0] ? acc_next[AccHalf-1:0] : acc_same[AccHalf-1:0];
      acc_q[AccWidth-1:AccHalf] <= part_new_column_q[1] ? acc_next[AccWidth-1:AccHalf] :
          acc_same[AccWidth-1:AccHalf];
      acc_column_q <= part_column_q;
    end
  end

  // Final shift
  assign acc_full = {acc_q, acc_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= acc_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done_q) begin
      result <= RESULT_WIDTH'($signed(acc_full) >>> shift_q);
    end
  end

endmodule
