// Unit testbench of the pilot tracker against the reference model

module tb_trk;

  import gmb_pkg::*;

  localparam time ClockPeriod = 2573ps;
  localparam int unsigned MinChecks = 500;

  logic        clk;
  logic        cpe_done;
  logic        line_card_done;
  int unsigned cpe_errors;
  int unsigned cpe_checks;
  int unsigned line_card_errors;
  int unsigned line_card_checks;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // The model keeps one state, so the builds run one after the other
  tb_trk_harness #(
      .NUM_LINES       (BuildCpe.num_lines),
      .LOG2N_MAX       (BuildCpe.log2n_max),
      .SAMPLES_PER_BEAT(BuildCpe.samples_per_beat)
  ) u_cpe (
      .clk        (clk),
      .start      (1'b1),
      .done       (cpe_done),
      .error_count(cpe_errors),
      .check_count(cpe_checks)
  );

  tb_trk_harness #(
      .NUM_LINES       (BuildLineCard.num_lines),
      .LOG2N_MAX       (BuildLineCard.log2n_max),
      .SAMPLES_PER_BEAT(BuildLineCard.samples_per_beat)
  ) u_line_card (
      .clk        (clk),
      .start      (cpe_done),
      .done       (line_card_done),
      .error_count(line_card_errors),
      .check_count(line_card_checks)
  );

  initial begin
    int unsigned errors;
    int unsigned checks;
    wait (cpe_done && line_card_done);
    repeat (10) @(posedge clk);
    errors = cpe_errors + line_card_errors;
    checks = cpe_checks + line_card_checks;
    $display("trk: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks >= MinChecks) begin
      $display("GMB-RESULT PASS trk checks=%0d", checks);
    end else begin
      $error("pilot tracker unit test failed");
      $display("GMB-RESULT FAIL trk checks=%0d errors=%0d", checks, errors);
    end
    $finish;
  end

endmodule
