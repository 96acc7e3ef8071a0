// Both builds released from reset out of an unknown state

`timescale 1ps / 1ps

module tb_reset_x;

  localparam int ResetCycles = 16;
  localparam int CheckedCycles = 2000;

  logic clk = 1'b0;
  always begin
    #1286 clk = 1'b1;
    #1287 clk = 1'b0;
  end

  logic rst_n;
  logic checking;
  logic read_start;
  logic cpe_read_done;
  logic lc_read_done;
  int   cpe_errors;
  int   lc_errors;

  tb_reset_x_build #(
      .LineCard(1'b0)
  ) u_cpe (
      .clk       (clk),
      .rst_n     (rst_n),
      .checking  (checking),
      .read_start(read_start),
      .read_done (cpe_read_done),
      .errors    (cpe_errors)
  );

  tb_reset_x_build #(
      .LineCard(1'b1)
  ) u_lc (
      .clk       (clk),
      .rst_n     (rst_n),
      .checking  (checking),
      .read_start(read_start),
      .read_done (lc_read_done),
      .errors    (lc_errors)
  );

  // Outputs are judged from the second cycle of reset on
  initial begin
    rst_n      = 1'b0;
    checking   = 1'b0;
    read_start = 1'b0;
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #100 rst_n = 1'b1;
    repeat (32) @(posedge clk);
    read_start = 1'b1;
    wait (cpe_read_done && lc_read_done);
    repeat (CheckedCycles) @(posedge clk);

    if (cpe_errors == 0 && lc_errors == 0) $display("GMB-RESULT PASS reset_x");
    else
      $display("GMB-RESULT FAIL reset_x, %0d CPE and %0d line-card errors", cpe_errors, lc_errors);
    $finish;
  end

endmodule
