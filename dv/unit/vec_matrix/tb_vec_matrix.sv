// Unit testbench of the vectoring matrix, both directions

module tb_vec_matrix;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 2;
  localparam int unsigned MinChecks = 20000;
  localparam int unsigned CycleLimit = 400000;

  logic                        clk;
  logic                        rst_n;
  logic                        rst_sync_n;
  logic        [Harnesses-1:0] harness_done;
  int unsigned                 harness_errors[Harnesses];
  int unsigned                 harness_checks[Harnesses];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  gmb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  tb_vec_matrix_harness #(
      .PART_WIDTH(32),
      .USER_WIDTH(21),
      .UPSTREAM  (1'b1),
      .NAME      ("us")
  ) u_us (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .done       (harness_done[0]),
      .error_count(harness_errors[0]),
      .check_count(harness_checks[0])
  );

  tb_vec_matrix_harness #(
      .PART_WIDTH(16),
      .USER_WIDTH(16),
      .UPSTREAM  (1'b0),
      .NAME      ("ds")
  ) u_ds (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .done       (harness_done[1]),
      .error_count(harness_errors[1]),
      .check_count(harness_checks[1])
  );

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    rst_n = 1'b0;
    #(ClockPeriod * 3 + ClockPeriod / 4);
    rst_n = 1'b1;

    // One reset in mid-traffic
    repeat (9000) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b1;

    fork
      wait (&harness_done);
      begin
        repeat (CycleLimit) @(posedge clk);
        $error("not finished after %0d cycles", CycleLimit);
      end
    join_any
    disable fork;
    @(posedge clk);

    total_errors = (&harness_done) ? 0 : 1;
    total_checks = 0;
    for (int unsigned index = 0; index < Harnesses; index++) begin
      total_errors += harness_errors[index];
      total_checks += harness_checks[index];
      if (harness_checks[index] < MinChecks) begin
        total_errors++;
        $error("harness %0d made only %0d checks", index, harness_checks[index]);
      end
    end
    $display("%0d checks, %0d errors", total_checks, total_errors);
    if (total_errors == 0) begin
      $display("GMB-RESULT PASS vec_matrix checks=%0d", total_checks);
    end else begin
      $display("GMB-RESULT FAIL vec_matrix");
      $fatal(1, "tb_vec_matrix failed");
    end
    $finish;
  end

endmodule
