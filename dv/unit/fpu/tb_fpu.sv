// Unit testbench of the solver's floating-point units against a C reference

module tb_fpu;
  import gmb_slv_pkg::*;

  import "DPI-C" function int unsigned fpu_ref_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fpu_ref_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fpu_ref_div(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fpu_ref_sqrt(input int unsigned a);
  import "DPI-C" function int unsigned fpu_ref_from_int48(
    input longint word,
    input int     scale
  );
  import "DPI-C" function int fpu_ref_to_int18(
    input int unsigned a,
    input int          scale
  );

  import "DPI-C" function int fpu_ref_cases(
    input int          op,
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int fpu_ref_from_int48_cases(input longint word);
  import "DPI-C" function int fpu_ref_to_int18_cases(
    input int unsigned a,
    input int          scale
  );

  localparam time ClockPeriod = 10ns;
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned ResetCycle = RandomCycles / 2;
  localparam int unsigned DrainCycles = 64;
  localparam int unsigned ValidPercent = 90;
  localparam int unsigned MinChecks = RandomCycles / 2;
  localparam int unsigned WordWidth = SlvCorDataWidth;

  typedef enum int {
    UNIT_ADD,
    UNIT_MUL,
    UNIT_DIV,
    UNIT_SQRT,
    UNIT_FROM_INT,
    UNIT_TO_INT,
    UNIT_COUNT
  } unit_e;

  // Special cases, as the reference classifies each operation
  typedef enum int {
    CASE_NAN_IN,
    CASE_INF_IN,
    CASE_SUBNORMAL_IN,
    CASE_SUBNORMAL_OUT,
    CASE_TINY_KEPT,
    CASE_OVERFLOW,
    CASE_DIVIDE_BY_ZERO,
    CASE_SQRT_NEGATIVE,
    CASE_INVALID,
    CASE_TIE,
    CASE_CLAMP,
    CASE_COUNT
  } case_e;

  localparam int OpAdd = 0;
  localparam int OpMul = 1;
  localparam int OpDiv = 2;
  localparam int OpSqrt = 3;
  localparam int unsigned MinCaseHits = 4;

  // Cases each unit must reach, one bit per case_e
  localparam logic [CASE_COUNT-1:0] RequiredCases[UNIT_COUNT] = '{
      11'b01100101111,
      11'b01100111111,
      11'b00101101111,
      11'b00010000111,
      11'b01000000000,
      11'b11000000011
  };

  typedef logic [WordWidth-1:0] check_word_t;

  typedef struct {
    check_word_t a;
    check_word_t b;
    check_word_t expected;
    int          cases;
  } check_t;

  // Operands that every unit must get right
  localparam int unsigned CornerCount = 28;
  localparam fp_t CornerValues[CornerCount] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h00FF_FFFF,
      32'h0100_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F00_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'h7F80_0001,
      32'hFFC0_0001,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3F80_0001,
      32'h3F7F_FFFF,
      32'h3FFF_FFFF,
      32'h4000_0000,
      32'h3380_0000,
      32'h3300_0000,
      32'h4B00_0000,
      32'h1F80_0000,
      32'h5F80_0000
  };

  logic clk;
  logic rst_n;

  logic add_in_valid;
  fp_t add_in_a;
  fp_t add_in_b;
  logic add_out_valid;
  fp_t add_out_result;

  logic mul_in_valid;
  fp_t mul_in_a;
  fp_t mul_in_b;
  logic mul_out_valid;
  fp_t mul_out_result;

  logic div_in_valid;
  fp_t div_in_a;
  fp_t div_in_b;
  logic div_out_valid;
  fp_t div_out_result;

  logic sqrt_in_valid;
  fp_t sqrt_in_a;
  logic sqrt_out_valid;
  fp_t sqrt_out_result;

  logic from_in_valid;
  logic [WordWidth-1:0] from_in_word;
  logic [SlvExpWidth-1:0] from_in_scale;
  logic from_out_valid;
  fp_t from_out_result;

  logic to_in_valid;
  fp_t to_in_a;
  logic signed [SlvTapScaleWidth-1:0] to_in_scale;
  logic to_out_valid;
  logic [SlvTapValueWidth-1:0] to_out_tap;

  check_t expected_queue[UNIT_COUNT][$];
  int unsigned check_count[UNIT_COUNT];
  int unsigned case_hits[UNIT_COUNT][CASE_COUNT];
  int unsigned error_count;

  // Units under test
  gmb_fp_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (add_in_valid),
      .in_a      (add_in_a),
      .in_b      (add_in_b),
      .out_valid (add_out_valid),
      .out_result(add_out_result)
  );

  gmb_fp_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mul_in_valid),
      .in_a      (mul_in_a),
      .in_b      (mul_in_b),
      .out_valid (mul_out_valid),
      .out_result(mul_out_result)
  );

  gmb_fp_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (div_in_valid),
      .in_a      (div_in_a),
      .in_b      (div_in_b),
      .out_valid (div_out_valid),
      .out_result(div_out_result)
  );

  gmb_fp_sqrt u_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sqrt_in_valid),
      .in_a      (sqrt_in_a),
      .out_valid (sqrt_out_valid),
      .out_result(sqrt_out_result)
  );

  gmb_fp_from_int48 u_from_int48 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (from_in_valid),
      .in_word   (from_in_word),
      .in_scale  (from_in_scale),
      .out_valid (from_out_valid),
      .out_result(from_out_result)
  );

  gmb_fp_to_int18 u_to_int18 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (to_in_valid),
      .in_a     (to_in_a),
      .in_scale (to_in_scale),
      .out_valid(to_out_valid),
      .out_tap  (to_out_tap)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Operand generators
  function automatic logic [FpFracWidth-1:0] random_fraction();
    case ($urandom_range(
        0, 3
    ))
      0: return FpFracWidth'($urandom);
      // few set bits, so that ties and exact results are common
      1: return FpFracWidth'($urandom) & (FpFracWidth'('1) << $urandom_range(4, FpFracWidth));
      2: return FpFracWidth'(1) << $urandom_range(0, FpFracWidth - 1);
      default: return FpFracWidth'('1) << $urandom_range(0, FpFracWidth - 1);
    endcase
  endfunction

  function automatic fp_t random_operand();
    logic sign;
    logic [FpExpWidth-1:0] exponent;
    sign = 1'($urandom);
    case ($urandom_range(
        0, 9
    ))
      0: return fp_t'($urandom);
      1: return CornerValues[$urandom_range(0, CornerCount-1)];
      2: exponent = FpExpWidth'($urandom_range(1, 40));
      3: exponent = FpExpWidth'($urandom_range(214, 254));
      4: exponent = FpExpWidth'($urandom_range(0, 2));
      default: exponent = FpExpWidth'($urandom_range(110, 144));
    endcase
    return {sign, exponent, random_fraction()};
  endfunction

  // Second operand of an addition, often close to the first or far below it
  function automatic fp_t partner_operand(input fp_t first);
    fp_t partner;
    case ($urandom_range(
        0, 4
    ))
      0: begin
        partner = first ^ (32'h8000_0000 | FpWidth'($urandom_range(0, 7)));
      end
      1: begin
        partner = first;
        partner[FpWidth-2-:FpExpWidth] = first[FpWidth-2-:FpExpWidth] -
            FpExpWidth'($urandom_range(0, 30));
        partner[FpFracWidth-1:0] = random_fraction();
        partner[FpWidth-1] = 1'($urandom);
      end
      default: partner = random_operand();
    endcase
    return partner;
  endfunction

  function automatic logic [WordWidth-1:0] random_word();
    logic [WordWidth-1:0] word;
    word = WordWidth'({$urandom, $urandom});
    case ($urandom_range(
        0, 5
    ))
      0: word = '0;
      1: word = WordWidth'(-1);
      2: word = {1'b1, {(WordWidth - 1) {1'b0}}};
      3: word = {1'b0, {(WordWidth - 1) {1'b1}}};
      // round-off position near a tie
      4:
      word = (WordWidth'(1) << $urandom_range(24, WordWidth - 2)) +
          (WordWidth'($urandom_range(0, 3)) << $urandom_range(0, 23));
      default: word = $signed(word) >>> $urandom_range(0, WordWidth - 1);
    endcase
    return word;
  endfunction

  // Drivers, each pushing the reference result
  task automatic drive_add(input fp_t a, input fp_t b);
    add_in_valid = 1'b1;
    add_in_a = a;
    add_in_b = b;
    expected_queue[UNIT_ADD].push_back('{a: check_word_t'(a), b: check_word_t'(b),
                                       expected: check_word_t'(fpu_ref_add(a, b)),
                                       cases: fpu_ref_cases(OpAdd, a, b)});
  endtask

  task automatic drive_mul(input fp_t a, input fp_t b);
    mul_in_valid = 1'b1;
    mul_in_a = a;
    mul_in_b = b;
    expected_queue[UNIT_MUL].push_back('{a: check_word_t'(a), b: check_word_t'(b),
                                       expected: check_word_t'(fpu_ref_mul(a, b)),
                                       cases: fpu_ref_cases(OpMul, a, b)});
  endtask

  task automatic drive_div(input fp_t a, input fp_t b);
    div_in_valid = 1'b1;
    div_in_a = a;
    div_in_b = b;
    expected_queue[UNIT_DIV].push_back('{a: check_word_t'(a), b: check_word_t'(b),
                                       expected: check_word_t'(fpu_ref_div(a, b)),
                                       cases: fpu_ref_cases(OpDiv, a, b)});
  endtask

  task automatic drive_sqrt(input fp_t a);
    sqrt_in_valid = 1'b1;
    sqrt_in_a = a;
    expected_queue[UNIT_SQRT].push_back('{a: check_word_t'(a), b: '0,
                                        expected: check_word_t'(fpu_ref_sqrt(a)),
                                        cases: fpu_ref_cases(OpSqrt, a, 0)});
  endtask

  task automatic drive_from_int(input logic [WordWidth-1:0] word,
                                input logic [SlvExpWidth-1:0] scale);
    from_in_valid = 1'b1;
    from_in_word  = word;
    from_in_scale = scale;
    expected_queue[UNIT_FROM_INT].push_back(
        '{a: word, b: check_word_t'(scale),
        expected: check_word_t'(fpu_ref_from_int48(longint'($signed(word)), int'(scale))),
        cases: fpu_ref_from_int48_cases(longint'($signed(word)))});
  endtask

  task automatic drive_to_int(input fp_t a, input logic signed [SlvTapScaleWidth-1:0] scale);
    to_in_valid = 1'b1;
    to_in_a = a;
    to_in_scale = scale;
    expected_queue[UNIT_TO_INT].push_back(
        '{a: check_word_t'(a), b: check_word_t'(unsigned'(scale)),
        expected: check_word_t'(unsigned'(SlvTapValueWidth'(fpu_ref_to_int18(a, int'(scale))))),
        cases: fpu_ref_to_int18_cases(a, int'(scale))});
  endtask

  task automatic idle_all();
    add_in_valid = 1'b0;
    mul_in_valid = 1'b0;
    div_in_valid = 1'b0;
    sqrt_in_valid = 1'b0;
    from_in_valid = 1'b0;
    to_in_valid = 1'b0;
    add_in_a = 'x;
    add_in_b = 'x;
    mul_in_a = 'x;
    mul_in_b = 'x;
    div_in_a = 'x;
    div_in_b = 'x;
    sqrt_in_a = 'x;
    from_in_word = 'x;
    from_in_scale = 'x;
    to_in_a = 'x;
    to_in_scale = 'x;
  endtask

  function automatic string unit_name(input int unit);
    unit_e kind;
    kind = unit_e'(unit);
    return kind.name();
  endfunction

  function automatic bit draw_valid();
    return $urandom_range(0, 99) < ValidPercent;
  endfunction

  // Scale that brings a random operand near the tap range
  function automatic logic signed [SlvTapScaleWidth-1:0] tap_scale_for(input fp_t a);
    int scale;
    scale = int'(FpBias) + $urandom_range(0, 19) - 2 - int'(a[FpWidth-2-:FpExpWidth]);
    if ($urandom_range(0, 9) == 0) begin
      scale = $urandom_range(0, 511) - 256;
    end
    if (scale > 255) begin
      scale = 255;
    end
    if (scale < -256) begin
      scale = -256;
    end
    return SlvTapScaleWidth'(scale);
  endfunction

  task automatic drive_random_cycle();
    fp_t a;
    idle_all();
    if (draw_valid()) begin
      a = random_operand();
      drive_add(a, partner_operand(a));
    end
    if (draw_valid()) begin
      drive_mul(random_operand(), random_operand());
    end
    if (draw_valid()) begin
      drive_div(random_operand(), random_operand());
    end
    if (draw_valid()) begin
      drive_sqrt(random_operand());
    end
    if (draw_valid()) begin
      drive_from_int(random_word(), SlvExpWidth'($urandom));
    end
    if (draw_valid()) begin
      a = random_operand();
      drive_to_int(a, tap_scale_for(a));
    end
  endtask

  // Compare one output with the oldest expected result
  task automatic check_output(input unit_e unit, input check_word_t actual);
    check_t entry;
    if (expected_queue[unit].size() == 0) begin
      $error("%s: output with no input", unit.name());
      error_count++;
      return;
    end
    entry = expected_queue[unit].pop_front();
    check_count[unit]++;
    for (int kind = 0; kind < CASE_COUNT; kind++) begin
      if (entry.cases[kind]) case_hits[unit][kind]++;
    end
    if (actual != entry.expected) begin
      $error("%s: a=%h b=%h got %h expected %h", unit.name(), entry.a, entry.b, actual,
             entry.expected);
      error_count++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (add_out_valid) begin
        check_output(UNIT_ADD, check_word_t'(add_out_result));
      end
      if (mul_out_valid) begin
        check_output(UNIT_MUL, check_word_t'(mul_out_result));
      end
      if (div_out_valid) begin
        check_output(UNIT_DIV, check_word_t'(div_out_result));
      end
      if (sqrt_out_valid) begin
        check_output(UNIT_SQRT, check_word_t'(sqrt_out_result));
      end
      if (from_out_valid) begin
        check_output(UNIT_FROM_INT, check_word_t'(from_out_result));
      end
      if (to_out_valid) begin
        check_output(UNIT_TO_INT, check_word_t'(to_out_tap));
      end
    end
  end

  // No output may survive a reset
  always @(negedge clk) begin
    #1;
    if (!rst_n && (add_out_valid || mul_out_valid || div_out_valid || sqrt_out_valid
        || from_out_valid || to_out_valid)) begin
      $error("output valid during reset");
      error_count++;
    end
  end

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int unit = 0; unit < UNIT_COUNT; unit++) begin
      expected_queue[unit].delete();
    end
    rst_n = 1'b1;
  endtask

  initial begin
    error_count = 0;
    for (int unit = 0; unit < UNIT_COUNT; unit++) begin
      check_count[unit] = 0;
      for (int kind = 0; kind < CASE_COUNT; kind++) case_hits[unit][kind] = 0;
    end
    idle_all();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every pair of corner operands, back to back
    for (int first = 0; first < CornerCount; first++) begin
      for (int second = 0; second < CornerCount; second++) begin
        @(negedge clk);
        idle_all();
        drive_add(CornerValues[first], CornerValues[second]);
        drive_mul(CornerValues[first], CornerValues[second]);
        drive_div(CornerValues[first], CornerValues[second]);
        drive_sqrt(CornerValues[second]);
        drive_to_int(CornerValues[first], SlvTapScaleWidth'(second * 9 - 128));
        drive_from_int(random_word(), SlvExpWidth'(second * 2));
      end
    end

    // Directed special cases: ties to even, a sum and a product just below
    // 2^-126, overflow, division by zero and square roots of negatives
    @(negedge clk);
    idle_all();
    for (int step = 0; step < 8; step++) begin
      @(negedge clk);
      idle_all();
      drive_add(32'h3F80_0001 + step, 32'h3380_0000);
      drive_mul(32'h3F80_0800 + (step << 12), 32'h3F80_0800 + (step << 12));
      drive_div(32'h3F80_0000 + step, {step[0], 31'h0});
      drive_sqrt(32'hBF80_0000 + (step << 20));
      drive_from_int((WordWidth'(1) << (24 + step)) + (WordWidth'(1) << step), SlvExpWidth'(step));
      drive_to_int($shortrealtobits(shortreal'(2 * step + 1)), -SlvTapScaleWidth'(1));
      @(negedge clk);
      idle_all();
      drive_add(32'h0080_0001 + step, 32'h8080_0000);
      drive_mul(32'h3F7F_FFFF - (step << 23), 32'h0080_0000 + (step << 23));
      drive_div(32'h7F7F_FFFF - step, 32'h3F00_0000);
      drive_sqrt(32'h0000_0001 + step);
      drive_from_int(WordWidth'(step), SlvExpWidth'(0));
      drive_to_int(32'h7F7F_FFFF - step, SlvTapScaleWidth'(0));
    end

    // Random traffic, with a reset in the middle of it
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      @(negedge clk);
      if (cycle == ResetCycle) begin
        idle_all();
        apply_reset();
      end
      drive_random_cycle();
    end

    @(negedge clk);
    idle_all();
    repeat (DrainCycles) @(negedge clk);

    for (int unit = 0; unit < UNIT_COUNT; unit++) begin
      if (expected_queue[unit].size() != 0) begin
        $error("%s: %0d results missing", unit_name(unit), expected_queue[unit].size());
        error_count++;
      end
      if (check_count[unit] < MinChecks) begin
        $error("%s: only %0d results checked", unit_name(unit), check_count[unit]);
        error_count++;
      end
      $display("%s: %0d results checked", unit_name(unit), check_count[unit]);
    end

    // Every special case of every unit was reached, counted by the reference
    for (int unit = 0; unit < UNIT_COUNT; unit++) begin
      for (int kind = 0; kind < CASE_COUNT; kind++) begin
        case_e name;
        name = case_e'(kind);
        if (RequiredCases[unit][kind]) begin
          $display("%s %s: %0d", unit_name(unit), name.name(), case_hits[unit][kind]);
          if (case_hits[unit][kind] < MinCaseHits) begin
            $error("%s: %s reached %0d times", unit_name(unit), name.name(), case_hits[unit][kind]);
            error_count++;
          end
        end
      end
    end

    if (error_count == 0) begin
      $display("GMB-RESULT PASS fpu");
    end else begin
      $display("GMB-RESULT FAIL fpu errors=%0d", error_count);
    end
    $finish;
  end

endmodule
