// Unit testbench of the Goertzel engine against a double-precision DFT

module tb_goertzel;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 2;
  localparam int unsigned MinChecks = 30;

  logic                        clk;
  logic                        rst_n;
  logic        [Harnesses-1:0] harness_done;
  int unsigned                 harness_errors[Harnesses];
  int unsigned                 harness_checks[Harnesses];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // CPE: one line, two samples per beat, a beat every 8 cycles
  tb_goertzel_harness #(
      .NUM_LINES       (1),
      .SAMPLES_PER_BEAT(2),
      .FRAME_CYCLES    (8)
  ) u_cpe (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (harness_done[0]),
      .error_count(harness_errors[0]),
      .check_count(harness_checks[0])
  );

  // Line card: four lines, one sample per line every 11 cycles
  tb_goertzel_harness #(
      .NUM_LINES       (4),
      .SAMPLES_PER_BEAT(1),
      .FRAME_CYCLES    (11)
  ) u_line_card (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (harness_done[1]),
      .error_count(harness_errors[1]),
      .check_count(harness_checks[1])
  );

  initial begin
    int unsigned errors;
    int unsigned checks;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (&harness_done);
    repeat (10) @(posedge clk);
    errors = 0;
    checks = 0;
    for (int i = 0; i < Harnesses; i++) begin
      errors += harness_errors[i];
      checks += harness_checks[i];
    end
    $display("goertzel: %0d bins checked, %0d errors", checks, errors);
    if (errors == 0 && checks >= MinChecks) begin
      $display("GMB-RESULT PASS");
    end else begin
      $error("goertzel unit test failed");
      $display("GMB-RESULT FAIL");
    end
    $finish;
  end

endmodule
