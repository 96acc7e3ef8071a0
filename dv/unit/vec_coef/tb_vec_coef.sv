// Unit testbench of the coefficient stores and the reciprocal

module tb_vec_coef;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 3;
  localparam int unsigned MinChecks = 10000;
  localparam int unsigned CycleLimit = 3000000;

  logic                        clk;
  logic        [Harnesses-1:0] harness_done;
  int unsigned                 harness_errors[Harnesses];
  int unsigned                 harness_checks[Harnesses];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  tb_vec_coef_store #(
      .UPSTREAM(1'b1),
      .SEED    (11)
  ) u_upstream (
      .clk        (clk),
      .done       (harness_done[0]),
      .error_count(harness_errors[0]),
      .check_count(harness_checks[0])
  );

  tb_vec_coef_store #(
      .UPSTREAM(1'b0),
      .SEED    (23)
  ) u_downstream (
      .clk        (clk),
      .done       (harness_done[1]),
      .error_count(harness_errors[1]),
      .check_count(harness_checks[1])
  );

  tb_vec_coef_recip u_recip (
      .clk        (clk),
      .done       (harness_done[2]),
      .error_count(harness_errors[2]),
      .check_count(harness_checks[2])
  );

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    int unsigned cycles;

    cycles = 0;
    while (harness_done !== '1 && cycles < CycleLimit) begin
      @(posedge clk);
      cycles++;
    end

    total_errors = 0;
    total_checks = 0;
    for (int harness = 0; harness < Harnesses; harness++) begin
      total_errors += harness_errors[harness];
      total_checks += harness_checks[harness];
      $display("harness %0d: %0d checks, %0d errors", harness, harness_checks[harness],
               harness_errors[harness]);
    end
    if (harness_done !== '1) begin
      $display("GMB-RESULT FAIL vec_coef: harnesses %b did not finish", harness_done);
      $fatal(1, "tb_vec_coef timed out");
    end else if (total_errors == 0 && total_checks >= MinChecks) begin
      $display("GMB-RESULT PASS vec_coef checks=%0d", total_checks);
    end else begin
      $display("GMB-RESULT FAIL vec_coef errors=%0d checks=%0d", total_errors, total_checks);
      $fatal(1, "tb_vec_coef failed");
    end
    $finish;
  end

endmodule
