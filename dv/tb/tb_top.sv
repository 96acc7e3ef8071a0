// Top-level testbench of both builds, GMB_BUILD_LC selects the line card

`timescale 1ps / 1ps

module tb_top;
  import gmb_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;
  import gmb_tb_slv_tests_pkg::*;
  import gmb_tb_track_tests_pkg::*;
  import gmb_tb_noise_tests_pkg::*;
  import gmb_tb_lines_tests_pkg::*;
  import gmb_tb_tseq_tests_pkg::*;

`ifdef GMB_BUILD_LC
  localparam bit LineCard = 1'b1;
  localparam int unsigned Lines = BuildLineCard.num_lines;
  `define GMB_TB_DUT gmb_eq_lc
`else
  localparam bit LineCard = 1'b0;
  localparam int unsigned Lines = BuildCpe.num_lines;
  `define GMB_TB_DUT gmb_eq_cpe
`endif

  // 388.608 MHz
  localparam int HalfPeriodHigh = 1287;
  localparam int HalfPeriodLow = 1286;

  logic clk = 1'b0;
  always begin
    #HalfPeriodLow clk = 1'b1;
    #HalfPeriodHigh clk = 1'b0;
  end

  gmb_tb_if bus (.clk(clk));

  logic [Lines-1:0][VcxoWidth-1:0] dut_vcxo_word;
  logic [Lines-1:0]                dut_vcxo_update;

  assign bus.vcxo_word   = (LinesMax * VcxoWidth)'(dut_vcxo_word);
  assign bus.vcxo_update = LinesMax'(dut_vcxo_update);

  localparam int unsigned AfeDataWidth = AfeSampleWidth * (LineCard ? 1 : 2);

  logic [AfeDataWidth-1:0] dut_afe_tdata;
  assign dut_afe_tdata = bus.s_afe_tdata[AfeDataWidth-1:0];

  `GMB_TB_DUT u_dut (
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
      .s_afe_tvalid(bus.s_afe_tvalid),
      .s_afe_tready(bus.s_afe_tready),
      .s_afe_tdata (dut_afe_tdata),
`ifdef GMB_BUILD_LC
      .s_afe_tid   (bus.s_afe_tid),
`endif
      .m_fft_tvalid(bus.m_fft_tvalid),
      .m_fft_tready(bus.m_fft_tready),
      .m_fft_tdata (bus.m_fft_tdata),
      .m_fft_tid   (bus.m_fft_tid),
      .m_fft_tuser (bus.m_fft_tuser),
      .m_fft_tlast (bus.m_fft_tlast),
      .s_fft_tvalid(bus.s_fft_tvalid),
      .s_fft_tready(bus.s_fft_tready),
      .s_fft_tdata (bus.s_fft_tdata),
      .s_fft_tid   (bus.s_fft_tid),
      .s_fft_tuser (bus.s_fft_tuser),
      .s_fft_tlast (bus.s_fft_tlast),
      .m_dmp_tvalid(bus.m_dmp_tvalid),
      .m_dmp_tready(bus.m_dmp_tready),
      .m_dmp_tdata (bus.m_dmp_tdata),
      .m_dmp_tid   (bus.m_dmp_tid),
      .m_dmp_tuser (bus.m_dmp_tuser),
      .m_dmp_tlast (bus.m_dmp_tlast),
      .vcxo_word   (dut_vcxo_word),
      .vcxo_update (dut_vcxo_update),
      .irq         (bus.irq)
  );

  gmb_tb_env  env;
  gmb_tb_test test;
  string      test_name;
  string      build_name;
  int         seed;
  longint     max_cycles;
  longint     watchdog_count;

  // Reset falls just after time 0 so the design sees a falling edge from its random start state
  initial begin
    bus.rst_n = 1'b1;
    #100 bus.rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    env  = new(bus, LineCard, test_name, seed);
    test = make_test(test_name, env);
    if (test == null) test = make_train_test(test_name, env);
    if (test == null) test = make_slv_test(test_name, env);
    if (test == null) test = make_track_test(test_name, env);
    if (test == null) test = make_noise_test(test_name, env);
    if (test == null) test = make_lines_test(test_name, env);
    if (test == null) test = make_tseq_test(test_name, env);
    if (test == null) test = gmb_tb_seqfault_tests_pkg::make_seqfault_test(test_name, env);
    if (test == null) test = gmb_tb_signoff_tests_pkg::make_signoff_test(test_name, env);
    if (test == null) env.report($sformatf("no test named %s", test_name), 0);
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    build_name = LineCard ? "line card" : "CPE";
    $display("GMB-TB test %s seed %0d build %s", test_name, seed, build_name);
    env.start();
    test.run();
  end

  // Watchdog: a hung test ends with a result line
  initial begin
    watchdog_count = 0;
    @(posedge clk);
    while (env == null) @(posedge clk);
    forever begin
      @(posedge clk);
      watchdog_count++;
      if (watchdog_count > max_cycles && max_cycles > 0) begin
        $display("GMB-RESULT FAIL %s watchdog after %0d cycles (model checks %0d)", test_name,
                 watchdog_count, gmb_tb_model_pkg::gmb_m_checks());
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
