// Top-level testbench of the vectoring block

`timescale 1ps / 1ps

module tb_vec;
  import gmb_vec_tb_util_pkg::*;
  import gmb_vec_tb_agents_pkg::*;
  import gmb_vec_tb_env_pkg::*;
  import gmb_vec_tb_tests_pkg::*;
  import gmb_vec_tb_flush_tests_pkg::*;
  import gmb_vec_tb_busy_tests_pkg::*;

  // 388.608 MHz
  localparam int HalfPeriodHigh = 1287;
  localparam int HalfPeriodLow = 1286;

  logic clk = 1'b0;
  always begin
    #HalfPeriodLow clk = 1'b1;
    #HalfPeriodHigh clk = 1'b0;
  end

  gmb_vec_tb_if bus (.clk(clk));

  gmb_vec u_dut (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .paddr       (bus.paddr),
      .psel        (bus.psel),
      .penable     (bus.penable),
      .pwrite      (bus.pwrite),
      .pwdata      (bus.pwdata),
      .pstrb       (bus.pstrb),
      .pprot       (bus.pprot),
      .prdata      (bus.prdata),
      .pready      (bus.pready),
      .pslverr     (bus.pslverr),
      .s_us_tvalid (bus.s_us_tvalid),
      .s_us_tready (bus.s_us_tready),
      .s_us_tdata  (bus.s_us_tdata),
      .s_us_tid    (bus.s_us_tid),
      .s_us_tuser  (bus.s_us_tuser),
      .s_us_tlast  (bus.s_us_tlast),
      .m_us_tvalid (bus.m_us_tvalid),
      .m_us_tready (bus.m_us_tready),
      .m_us_tdata  (bus.m_us_tdata),
      .m_us_tid    (bus.m_us_tid),
      .m_us_tuser  (bus.m_us_tuser),
      .m_us_tlast  (bus.m_us_tlast),
      .s_ds_tvalid (bus.s_ds_tvalid),
      .s_ds_tready (bus.s_ds_tready),
      .s_ds_tdata  (bus.s_ds_tdata),
      .s_ds_tid    (bus.s_ds_tid),
      .s_ds_tuser  (bus.s_ds_tuser),
      .s_ds_tlast  (bus.s_ds_tlast),
      .m_ds_tvalid (bus.m_ds_tvalid),
      .m_ds_tready (bus.m_ds_tready),
      .m_ds_tdata  (bus.m_ds_tdata),
      .m_ds_tid    (bus.m_ds_tid),
      .m_ds_tuser  (bus.m_ds_tuser),
      .m_ds_tlast  (bus.m_ds_tlast),
      .s_err_tvalid(bus.s_err_tvalid),
      .s_err_tready(bus.s_err_tready),
      .s_err_tdata (bus.s_err_tdata),
      .s_err_tid   (bus.s_err_tid),
      .s_err_tuser (bus.s_err_tuser),
      .s_err_tlast (bus.s_err_tlast),
      .irq         (bus.irq)
  );

  gmb_vec_env  env;
  gmb_vec_test test;
  string       test_name;
  int          seed;
  longint      max_cycles;
  longint      watchdog_count;

  // Reset falls just after time 0 so the design sees a falling edge from its random start state
  initial begin
    bus.rst_n = 1'b1;
    #100 bus.rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "vec_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    $display("GMB-TB test %s seed %0d", test_name, seed);
    env  = new(bus, seed);
    test = make_test(test_name, env);
    if (test == null) test = make_flush_test(test_name, env);
    if (test == null) test = make_busy_test(test_name, env);
    if (test == null) begin
      $display("GMB-RESULT FAIL %s: no such test", test_name);
      $fatal(1, "unknown test");
    end
    env.start();
    test.run();
    env.finish(test_name);
  end

  // Watchdog
  initial begin
    watchdog_count = 0;
    forever begin
      @(posedge clk);
      watchdog_count++;
      if (max_cycles > 0 && watchdog_count > max_cycles) begin
        $display("GMB-RESULT FAIL %s watchdog after %0d cycles (checks %0d, errors %0d)",
                 test_name, watchdog_count, gmb_vec_log::checks, gmb_vec_log::errors);
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
