// Unit testbench of the vectoring buffer, both directions' parameters

module tb_vec_buffer;
  import gmb_vec_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 2;
  localparam int unsigned MinChecks = 10000;

  logic                        clk;
  logic        [Harnesses-1:0] harness_done;
  int unsigned                 harness_errors[Harnesses];
  int unsigned                 harness_checks[Harnesses];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  tb_vec_buffer_harness #(
      .PART_WIDTH(VecUsPartWidth),
      .USER_WIDTH(VecUsUserWidth),
      .HAS_REF   (1'b1),
      .SEED      (11)
  ) u_upstream (
      .clk        (clk),
      .done       (harness_done[0]),
      .error_count(harness_errors[0]),
      .check_count(harness_checks[0])
  );

  tb_vec_buffer_harness #(
      .PART_WIDTH(VecDsPartWidth),
      .USER_WIDTH(VecDsUserWidth),
      .HAS_REF   (1'b0),
      .SEED      (23)
  ) u_downstream (
      .clk        (clk),
      .done       (harness_done[1]),
      .error_count(harness_errors[1]),
      .check_count(harness_checks[1])
  );

  initial begin
    int unsigned errors;
    int unsigned checks;
    // The harnesses clear their done flags at time 0, whatever the start state
    @(posedge clk);
    wait (&harness_done);
    errors = 0;
    checks = 0;
    for (int unsigned i = 0; i < Harnesses; i++) begin
      errors += harness_errors[i];
      checks += harness_checks[i];
    end
    $display("tb_vec_buffer: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks >= MinChecks) begin
      $display("GMB-RESULT PASS");
    end else begin
      $display("GMB-RESULT FAIL");
    end
    $finish;
  end

endmodule
