// Integration bench: the line card with the upstream canceller between its FFT engine and its FEQ

`timescale 1ps / 1ps

module tb_vec_int;
  import gmb_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_vec_tb_util_pkg::*;
  import gmb_vec_tb_agents_pkg::*;
  import gmb_vec_tb_env_pkg::*;
  import gmb_vec_int_pkg::*;

  localparam int unsigned Lines = BuildLineCard.num_lines;

  // 388.608 MHz
  localparam int HalfPeriodHigh = 1287;
  localparam int HalfPeriodLow = 1286;

  logic clk = 1'b0;
  always begin
    #HalfPeriodLow clk = 1'b1;
    #HalfPeriodHigh clk = 1'b0;
  end

  // Line card pins, the FFT engine's side and the vectoring block's pins
  gmb_tb_if bus (.clk(clk));
  gmb_tb_if fft_bus (.clk(clk));
  gmb_vec_tb_if vec_bus (.clk(clk));

  logic [Lines-1:0][VcxoWidth-1:0] dut_vcxo_word;
  logic [Lines-1:0]                dut_vcxo_update;

  assign bus.vcxo_word   = (LinesMax * VcxoWidth)'(dut_vcxo_word);
  assign bus.vcxo_update = LinesMax'(dut_vcxo_update);

  // FFT engine model toward the canceller, crosstalk added on the way
  gmb_vec_int_fext fext;
  int              fext_tone;

  assign bus.m_fft_tready     = fft_bus.m_fft_tready;
  assign fft_bus.s_fft_tready = vec_bus.s_us_tready;
  assign vec_bus.s_us_tvalid  = fft_bus.s_fft_tvalid;
  assign vec_bus.s_us_tid     = fft_bus.s_fft_tid;
  assign vec_bus.s_us_tuser   = fft_bus.s_fft_tuser;
  assign vec_bus.s_us_tlast   = fft_bus.s_fft_tlast;

  always @(fft_bus.s_fft_tvalid, fft_bus.s_fft_tdata, fft_bus.s_fft_tid, fft_bus.s_fft_tuser,
           fext_tone) begin
    if (fext != null && fft_bus.s_fft_tvalid === 1'b1)
      vec_bus.s_us_tdata = fext.apply(
        int'(fft_bus.s_fft_tid), int'(fft_bus.s_fft_tuser), fext_tone, fft_bus.s_fft_tdata
      );
    else vec_bus.s_us_tdata = fft_bus.s_fft_tdata;
  end

  always @(posedge clk) begin
    if (vec_bus.s_us_tvalid === 1'b1 && vec_bus.s_us_tready === 1'b1)
      fext_tone <= (vec_bus.s_us_tlast === 1'b1) ? 0 : fext_tone + 1;
    if (vec_bus.rst_n !== 1'b1) fext_tone <= 0;
  end

  // Canceller output into the line card's FEQ
  assign bus.s_fft_tvalid    = vec_bus.m_us_tvalid;
  assign bus.s_fft_tdata     = vec_bus.m_us_tdata;
  assign bus.s_fft_tid       = vec_bus.m_us_tid;
  assign bus.s_fft_tuser     = vec_bus.m_us_tuser;
  assign bus.s_fft_tlast     = vec_bus.m_us_tlast;
  assign vec_bus.m_us_tready = bus.s_fft_tready;

  gmb_eq_lc u_dut (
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
      .s_afe_tdata (bus.s_afe_tdata[AfeSampleWidth-1:0]),
      .s_afe_tid   (bus.s_afe_tid),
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

  gmb_vec u_vec (
      .clk         (clk),
      .rst_n       (vec_bus.rst_n),
      .paddr       (vec_bus.paddr),
      .psel        (vec_bus.psel),
      .penable     (vec_bus.penable),
      .pwrite      (vec_bus.pwrite),
      .pwdata      (vec_bus.pwdata),
      .pstrb       (vec_bus.pstrb),
      .pprot       (vec_bus.pprot),
      .prdata      (vec_bus.prdata),
      .pready      (vec_bus.pready),
      .pslverr     (vec_bus.pslverr),
      .s_us_tvalid (vec_bus.s_us_tvalid),
      .s_us_tready (vec_bus.s_us_tready),
      .s_us_tdata  (vec_bus.s_us_tdata),
      .s_us_tid    (vec_bus.s_us_tid),
      .s_us_tuser  (vec_bus.s_us_tuser),
      .s_us_tlast  (vec_bus.s_us_tlast),
      .m_us_tvalid (vec_bus.m_us_tvalid),
      .m_us_tready (vec_bus.m_us_tready),
      .m_us_tdata  (vec_bus.m_us_tdata),
      .m_us_tid    (vec_bus.m_us_tid),
      .m_us_tuser  (vec_bus.m_us_tuser),
      .m_us_tlast  (vec_bus.m_us_tlast),
      .s_ds_tvalid (vec_bus.s_ds_tvalid),
      .s_ds_tready (vec_bus.s_ds_tready),
      .s_ds_tdata  (vec_bus.s_ds_tdata),
      .s_ds_tid    (vec_bus.s_ds_tid),
      .s_ds_tuser  (vec_bus.s_ds_tuser),
      .s_ds_tlast  (vec_bus.s_ds_tlast),
      .m_ds_tvalid (vec_bus.m_ds_tvalid),
      .m_ds_tready (vec_bus.m_ds_tready),
      .m_ds_tdata  (vec_bus.m_ds_tdata),
      .m_ds_tid    (vec_bus.m_ds_tid),
      .m_ds_tuser  (vec_bus.m_ds_tuser),
      .m_ds_tlast  (vec_bus.m_ds_tlast),
      .s_err_tvalid(vec_bus.s_err_tvalid),
      .s_err_tready(vec_bus.s_err_tready),
      .s_err_tdata (vec_bus.s_err_tdata),
      .s_err_tid   (vec_bus.s_err_tid),
      .s_err_tuser (vec_bus.s_err_tuser),
      .s_err_tlast (vec_bus.s_err_tlast),
      .irq         (vec_bus.irq)
  );

  gmb_tb_env              env;
  gmb_vec_env             vec;
  gmb_vec_int_descriptors descriptors;
  gmb_vec_int_test        test;
  string                  test_name;
  int                     seed;
  longint                 max_cycles;
  longint                 watchdog_count;

  // Both resets fall just after time 0 so each design sees a falling edge from its random start
  initial begin
    bus.rst_n = 1'b1;
    vec_bus.rst_n = 1'b1;
    #100 bus.rst_n = 1'b0;
    vec_bus.rst_n = 1'b0;
  end

  // The canceller's ports other than upstream stay idle; the line card drives upstream.
  // Its monitor starts at the second edge, because flops with a random start state are only
  // seen reset from there, as in the line card's monitor.
  task automatic start_vectoring();
    vec.apb.idle();
    fork
      vec.src[PortDs].run();
      vec.src[PortErr].run();
      vec.ready[DirDs].run();
      begin
        @(posedge clk);
        fork
          vec.mon.run();
          vec.mon.watch_irq();
        join_none
      end
    join_none
    repeat (4) @(negedge clk);
    vec_bus.rst_n = 1'b1;
    vec.wait_live();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "vec_int_fext";
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    env = new(bus, 1'b1, test_name, seed);
    env.fft = new(fft_bus, env.rng, env.state);
    env.mon.fft = env.fft;
    vec = new(vec_bus, seed);
    fext = new();
    descriptors = new(bus, env.state);
    test = make_int_test(test_name, env, vec, fext, descriptors);
    if (test == null) env.report($sformatf("no test named %s", test_name), 0);
    $display("GMB-TB test %s seed %0d build line card with the upstream canceller", test_name,
             seed);
    start_vectoring();
    env.start();
    fork
      descriptors.run();
    join_none
    test.run();
  end

  // Watchdog: a hung test ends with a result line
  initial begin
    watchdog_count = 0;
    forever begin
      @(posedge clk);
      watchdog_count++;
      if (watchdog_count > max_cycles && max_cycles > 0) begin
        $display("GMB-RESULT FAIL %s watchdog after %0d cycles", test_name, watchdog_count);
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
