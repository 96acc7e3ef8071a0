// Unit testbench of the common wrappers

module tb_common;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned Harnesses = 8;
  localparam int unsigned MinChecks = 1000;

  logic                        clk;
  logic                        rst_n;
  logic                        rst_sync_n;
  logic        [Harnesses-1:0] harness_done;
  int unsigned                 harness_errors[Harnesses];
  int unsigned                 harness_checks[Harnesses];
  int unsigned                 sync_errors;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  gmb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // RAMs in flops
  tb_common_ram #(
      .DEPTH(64),
      .WIDTH(40)
  ) u_ram_flop (
      .clk        (clk),
      .done       (harness_done[0]),
      .error_count(harness_errors[0]),
      .check_count(harness_checks[0])
  );

  tb_common_ram #(
      .DEPTH(100),
      .WIDTH(16)
  ) u_ram_flop_odd (
      .clk        (clk),
      .done       (harness_done[1]),
      .error_count(harness_errors[1]),
      .check_count(harness_checks[1])
  );

  // RAMs on macros: depth tiles, width tiles and a short address
  tb_common_ram #(
      .DEPTH(5000),
      .WIDTH(24)
  ) u_ram_deep (
      .clk        (clk),
      .done       (harness_done[2]),
      .error_count(harness_errors[2]),
      .check_count(harness_checks[2])
  );

  tb_common_ram #(
      .DEPTH(256),
      .WIDTH(68)
  ) u_ram_wide (
      .clk        (clk),
      .done       (harness_done[3]),
      .error_count(harness_errors[3]),
      .check_count(harness_checks[3])
  );

  tb_common_ram #(
      .DEPTH(200),
      .WIDTH(40)
  ) u_ram_narrow (
      .clk        (clk),
      .done       (harness_done[4]),
      .error_count(harness_errors[4]),
      .check_count(harness_checks[4])
  );

  tb_common_ram #(
      .DEPTH(600),
      .WIDTH(80)
  ) u_ram_short_addr (
      .clk        (clk),
      .done       (harness_done[5]),
      .error_count(harness_errors[5]),
      .check_count(harness_checks[5])
  );

  // FIFOs
  tb_common_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .done       (harness_done[6]),
      .error_count(harness_errors[6]),
      .check_count(harness_checks[6])
  );

  tb_common_fifo #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_fifo_odd (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .done       (harness_done[7]),
      .error_count(harness_errors[7]),
      .check_count(harness_checks[7])
  );

  // Reset pulse between clock edges, then the release count
  task automatic pulse_reset(input int unsigned low_cycles);
    int unsigned release_cycles;
    @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      sync_errors++;
      $error("reset sync: output not asserted at once");
    end
    repeat (low_cycles) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b1;
    release_cycles = 0;
    while (rst_sync_n !== 1'b1 && release_cycles <= SyncStages) begin
      @(posedge clk);
      #1;
      release_cycles++;
    end
    if (release_cycles != SyncStages) begin
      sync_errors++;
      $error("reset sync: released after %0d cycles, expected %0d", release_cycles, SyncStages);
    end
  endtask

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    rst_n = 1'b0;
    sync_errors = 0;
    #(ClockPeriod * 3 + ClockPeriod / 4);
    rst_n = 1'b1;
    repeat (SyncStages + 1) @(posedge clk);
    if (rst_sync_n !== 1'b1) begin
      sync_errors++;
      $error("reset sync: not released after power-on reset");
    end

    // Resets in mid-traffic
    repeat (3000) @(posedge clk);
    pulse_reset(1);
    repeat (5000) @(posedge clk);
    pulse_reset(7);

    wait (&harness_done);
    @(posedge clk);

    total_errors = sync_errors;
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
      $display("GMB-RESULT PASS common checks=%0d", total_checks);
    end else begin
      $display("GMB-RESULT FAIL common");
      $fatal(1, "tb_common failed");
    end
    $finish;
  end

endmodule
