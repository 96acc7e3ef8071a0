// Top-level tests, picked by name

package gmb_tb_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;

  typedef int gmb_taps_t[ModelTapsMax];

  function automatic gmb_taps_t taps_pass();
    gmb_taps_t taps;
    foreach (taps[tap]) taps[tap] = 0;
    taps[0] = 65536;
    return taps;
  endfunction

  // A short low-pass pair, used with shift 8 so the TEQ output fills 24 bits
  function automatic gmb_taps_t taps_loaded();
    gmb_taps_t taps;
    foreach (taps[tap]) taps[tap] = 0;
    taps[0] = 49152;
    taps[1] = 16384;
    return taps;
  endfunction

  function automatic gmb_taps_t taps_other();
    gmb_taps_t taps;
    foreach (taps[tap]) taps[tap] = 0;
    taps[0] = 40960;
    taps[1] = 32768;
    taps[2] = -8192;
    taps[5] = 4096;
    return taps;
  endfunction

  virtual class gmb_tb_test;
    gmb_tb_env env;
    int        min_checks;

    function new(gmb_tb_env env);
      this.env   = env;
      min_checks = 100;
    endfunction

    pure virtual task body();

    task run();
      env.global_reset(4);
      body();
      env.finish(min_checks);
    endtask

    // Random reference window of N samples
    task write_reference(int line, int line_log2n);
      for (int word = 0; word < (1 << (line_log2n - 1)); word++)
        env.line_wr(line, env.regs.ref_window + 4 * word, env.rng.word());
    endtask

    // Plain running line: channel, pass-through TEQ, unity gains, default loading, unity FEQ
    task plain_line(int line, int line_log2n, int line_ce, int loop_id = 0);
      env.channel(line, line_log2n, line_ce, loop_id, 40.0);
      env.setup_line(line, line_log2n, line_ce, taps_pass(), 16, 0);
    endtask

    task expect_field(string what, int seen, int expected);
      if (seen != expected)
        gmb_tb_log::error($sformatf("%s is %0d, expected %0d", what, seen, expected));
    endtask

    task expect_line_reg(int line, int offset, int expected, string what);
      int value;
      env.line_rd(line, offset, value);
      expect_field($sformatf("line %0d %s", line, what), value, expected);
    endtask
  endclass

  // One line at N = 512 end to end
  class gmb_test_smoke extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 4 * 256;
    endfunction

    task body();
      plain_line(0, 9, 0);

      // Beats of a disabled line are taken and thrown away
      if (env.build.line_card) begin
        env.channel(2, 9, 0, 1, 40.0);
        env.afe.start(2);
      end

      env.enable_line(0);
      env.wait_dmp_symbols(0, 4);
    endtask
  endclass

  // Every FFT size with channel coefficients, decisions against the transmitter
  class gmb_test_sizes extends gmb_tb_test;
    bit measure_noise;
    int symbols_small;
    int symbols_large;

    function new(gmb_tb_env env);
      super.new(env);
      measure_noise = 0;
      symbols_small = 3;
      symbols_large = 2;
      min_checks = 2000;
    endfunction

    // One segment: the listed lines from global reset to drained
    task segment(int line_log2n[4], int line_ce[4], int lines, bit first);
      int largest = 0;
      if (!first) env.global_reset(4);
      for (int line = 0; line < lines; line++) begin
        env.channel(line, line_log2n[line], line_ce[line], (line + line_log2n[line]) % 4, 60.0);
        env.setup_line(line, line_log2n[line], line_ce[line], taps_loaded(), 8, 1);
        env.mon.decision_check[line] = line_ce[line] >= 1280;
        env.mon.decision_seq_base[line] = 0;
        if (line_log2n[line] > largest) largest = line_log2n[line];
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      for (int line = 0; line < lines; line++)
        env.wait_dmp_symbols(line, (line_log2n[line] >= 13) ? symbols_large : symbols_small);
      env.drain();
      for (int line = 0; line < lines; line++) begin
        if (env.mon.decision_check[line] && env.mon.line_decisions[line] == 0)
          gmb_tb_log::error($sformatf("no decision of line %0d was compared", line));
        env.mon.line_decisions[line] = 0;
        env.mon.decision_check[line] = 0;
        gmb_tb_log::note($sformatf(
                         "line %0d log2n=%0d ce=%0d done, %0d decisions so far, %0d wrong",
                         line,
                         line_log2n[line],
                         line_ce[line],
                         env.mon.decisions,
                         env.mon.decision_errors
                         ));
      end
    endtask

    task report_noise();
      for (int l2 = 9; l2 <= env.build.log2n_max; l2++) begin
        real worst = gmb_noise_worst_db(l2);
        $display("GMB-NOISE log2n=%0d worst_db=%0.2f", l2, worst);
        if (measure_noise && worst < 60.0)
          gmb_tb_log::error(
              $sformatf("implementation noise at log2n %0d is %0.2f dB below signal", l2, worst));
        if (measure_noise && worst >= 998.0)
          gmb_tb_log::error($sformatf("no tone measured at log2n %0d", l2));
      end
    endtask

    task body();
      int sizes[4];
      int ces  [4];
      gmb_noise_reset();
      if (env.build.line_card) begin
        sizes = '{13, 12, 11, 10};
        ces   = '{1280, 0, 1280, 1280};
        segment(sizes, ces, 4, 1);
        sizes = '{9, 9, 10, 12};
        ces   = '{1280, 0, 0, 1280};
        segment(sizes, ces, 4, 0);
      end else begin
        for (int l2 = 9; l2 <= 14; l2++) begin
          sizes = '{l2, 9, 9, 9};
          ces   = '{(l2 == 9 || l2 == 11) ? 0 : 1280, 0, 0, 0};
          segment(sizes, ces, 1, l2 == 9);
        end
      end
      if (env.mon.decisions == 0) gmb_tb_log::error("no decision was compared");
      if (env.mon.decision_errors != 0)
        gmb_tb_log::error($sformatf(
                          "%0d of %0d decisions differ from the transmitted points",
                          env.mon.decision_errors,
                          env.mon.decisions
                          ));
      report_noise();
    endtask
  endclass

  // The implementation-noise target at every size
  class gmb_test_noise extends gmb_test_sizes;
    function new(gmb_tb_env env);
      super.new(env);
      measure_noise = 1;
    endfunction
  endclass

  // Slips, stuffs, offsets, bank switches, a frame change and a reference symbol under traffic
  class gmb_test_slip_bank extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 20 * 256;
    endfunction

    task body();
      int line = 0;
      int regs_cmd_slip = env.regs.cmd_slip;
      int value;
      env.channel(line, 9, 0, 2, 40.0);
      env.setup_line(line, 9, 0, taps_pass(), 16, 0);
      env.write_teq(line, 1, taps_other(), 16);
      write_reference(line, 9);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_all);

      // Bystanders on the line card
      if (env.build.line_card) begin
        plain_line(1, 10, 1280, 1);
        plain_line(2, 9, 0, 3);
        plain_line(3, 9, 640, 0);
        for (int other = 1; other < 4; other++) env.enable_line(other);
      end

      env.enable_line(line);
      env.wait_dmp_symbols(line, 2);

      // CE = 0
      env.command(line, regs_cmd_slip, 0, "slip at CE 0");
      env.wait_dmp_symbols(line, 2);
      env.command(line, env.regs.cmd_stuff, 0, "stuff at D = 0");
      env.wait_dmp_symbols(line, 2);
      env.command(line, regs_cmd_slip | env.regs.cmd_bank_switch, 0, "slip with bank switch");
      env.wait_dmp_symbols(line, 2);
      env.held_write(line, env.regs.offset, 37, 0, "offset 37");
      env.wait_dmp_symbols(line, 2);
      env.held_write(line, env.regs.slope, 32'h0123_4567, 0, "slope", 300);
      env.wait_dmp_symbols(line, 2);
      env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
      env.wait_dmp_symbols(line, 3);

      // CE = 1,280, the second FRAME write wins
      gmb_tb_cover::hit("frame_written_twice");
      env.hold_line(line);
      env.line_wr(line, env.regs.frame, 10 | (640 << env.regs.frame_ce_shift));
      env.write_frame(line, 9, 1280);
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 2);
      env.command(line, env.regs.cmd_stuff, 0, "stuff at CE 1280");
      env.wait_dmp_symbols(line, 2);

      // Slip and bank switch by separate writes in one period
      gmb_tb_cover::hit("slip_and_bank_switch_one_period");
      env.hold_line(line);
      env.line_wr(line, env.regs.cmd, regs_cmd_slip);
      env.line_wr(line, env.regs.cmd, env.regs.cmd_bank_switch);
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 2);

      // Offset and stuff in one period
      gmb_tb_cover::hit("offset_and_stuff_one_period");
      env.hold_line(line);
      env.line_wr(line, env.regs.offset, 5);
      env.line_wr(line, env.regs.cmd, env.regs.cmd_stuff);
      env.line_wr(line, env.regs.slope, 32'hfff0_0000);
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 3);

      env.drain();
      expect_line_reg(line, env.regs.stuff_refused_count, 1, "STUFF_REFUSED_COUNT");
      gmb_tb_cover::hit("stuff_refused_at_d0");
      env.line_rd(line, env.regs.status, value);
      expect_field("ACTIVE_BANK", (value & env.regs.status_active_bank) != 0, 0);
      expect_field("EPOCH", (value >> env.regs.status_epoch_shift) & 15, 4);
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field("line IRQ_STATUS", value & env.regs.line_irq_all,
                   env.regs.line_irq_stuff_refused | env.regs.line_irq_bank_switched |
                       env.regs.line_irq_frame_applied | env.regs.line_irq_offset_applied |
                       env.regs.line_irq_ref_sent);
      if (env.mon.fft_ref_symbols[line] != 1)
        gmb_tb_log::error($sformatf(
                          "%0d reference symbols sent, expected 1", env.mon.fft_ref_symbols[line]));
    endtask
  endclass

  // Long FFT-engine stalls: whole symbols dropped and counted
  class gmb_test_backpressure extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 10 * 256;
    endfunction

    task body();
      int symbol_cycles;
      int drops;
      int total_drops = 0;
      int lines = env.build.num_lines;
      for (int line = 0; line < lines; line++) begin
        plain_line(line, 9, (line == 1) ? 1280 : 0, line);
        env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_sym_drop);
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      env.fft.ready_percent = 60;
      env.dmp.ready_percent = 70;
      env.wait_dmp_symbols(0, 2);

      // A stall of five to eight symbols, then one of two to four
      symbol_cycles = 11 * 512 / env.build.samples_per_beat;
      env.fft.stall_from = env.state.cycle;
      env.fft.stall_until = env.state.cycle + env.rng.range(5 * symbol_cycles, 8 * symbol_cycles);
      env.cycles(9 * symbol_cycles);
      env.wait_dmp_symbols(0, 2);
      env.fft.stall_from  = env.state.cycle;
      env.fft.stall_until = env.state.cycle + env.rng.range(2 * symbol_cycles, 4 * symbol_cycles);
      env.dmp.stall_from  = env.state.cycle + symbol_cycles;
      env.dmp.stall_until = env.state.cycle + 3 * symbol_cycles;
      env.cycles(4 * symbol_cycles);

      // Line 0 disabled in mid-symbol, its open symbol abandoned at the next enable
      gmb_tb_cover::hit("disable_mid_symbol");
      env.wait_dmp_symbols(0, 1);
      env.cycles(symbol_cycles / 2);
      env.hold_line(0);
      env.line_wr(0, env.regs.ctrl, 0);
      env.cycles(200);
      env.line_wr(0, env.regs.ctrl, env.regs.ctrl_enable);
      env.afe.start(0);
      env.wait_dmp_symbols(0, 3);

      env.drain();
      for (int line = 0; line < lines; line++) begin
        env.line_rd(line, env.regs.drop_count, drops);
        total_drops += drops;
      end
      if (total_drops == 0) gmb_tb_log::error("no symbol was dropped, the stalls were too short");
    endtask
  endclass

  // FFT stall of three symbols at the largest N, where a line's region holds two symbols. The
  // symbol that starts while one other is held finds exactly N/2 free words and must be admitted.
  class gmb_test_buffer_room extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 4 * 256;
    endfunction

    task body();
      int line_log2n = env.build.log2n_max;
      int symbol_cycles = 11 * (1 << line_log2n) / env.build.samples_per_beat;
      int drops;

      plain_line(0, line_log2n, 0);
      env.line_wr(0, env.regs.line_irq_enable, env.regs.line_irq_sym_drop);
      env.enable_line(0);
      env.wait_dmp_symbols(0, 1);

      env.fft.stall_from  = env.state.cycle;
      env.fft.stall_until = env.state.cycle + 3 * symbol_cycles;
      env.cycles(3 * symbol_cycles);
      env.wait_dmp_symbols(0, 3);
      env.drain();

      env.line_rd(0, env.regs.drop_count, drops);
      if (drops == 0) gmb_tb_log::error("no symbol was dropped, the stall was too short");
    endtask
  endclass

  // Each fault of the FFT return stream
  class gmb_test_fft_faults extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 20 * 256;
    endfunction

    task body();
      int lines = env.build.num_lines;
      int value;
      int expected_status;
      env.fft.fault_plan[4]  = FaultMissingLast;
      env.fft.fault_plan[8]  = FaultEarlyLast;
      env.fft.fault_plan[12] = FaultExtraTones;
      env.fft.fault_plan[16] = FaultWrongTag;
      env.fft.fault_plan[20] = FaultLostSymbol;
      env.wr(env.regs.global_addr(env.regs.global_irq_enable), env.regs.global_irq_all);
      for (int line = 0; line < lines; line++) plain_line(line, 9, 0, line);
      for (int line = 0; line < lines; line++) env.enable_line(line);
      while (env.fft.returned < 30) @(negedge env.vif.clk);
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 2);

      env.drain();
      if (env.fft.faults_done.size() != 5)
        gmb_tb_log::error($sformatf("%0d of 5 faults injected", env.fft.faults_done.size()));
      env.global_rd(env.regs.sym_long_count, value);
      expect_field("SYM_LONG_COUNT", value, 2);
      env.global_rd(env.regs.sym_short_count, value);
      expect_field("SYM_SHORT_COUNT", value, 1);
      env.global_rd(env.regs.sym_unmatched_count, value);
      expect_field("SYM_UNMATCHED_COUNT", value, 1);
      env.global_rd(env.regs.desc_skipped_count, value);
      expect_field("DESC_SKIPPED_COUNT", value, 3);
      expect_field("symbols closed with the error flag", env.mon.dmp_short_symbols, 1);

      expected_status = env.regs.global_irq_desc_skipped | env.regs.global_irq_sym_unmatched |
          env.regs.global_irq_sym_short | env.regs.global_irq_sym_long;
      env.global_rd(env.regs.global_irq_status, value);
      expect_field("global IRQ_STATUS", value, expected_status);
      if (env.vif.irq !== 1'b1) gmb_tb_log::error("irq low with enabled status bits set");
      env.wr(env.regs.global_addr(env.regs.global_irq_status), expected_status);
      env.global_rd(env.regs.global_irq_status, value);
      expect_field("global IRQ_STATUS after clearing", value, 0);
      env.cycles(2);
      if (env.vif.irq !== 1'b0) gmb_tb_log::error("irq still high after clearing");
    endtask
  endclass

  // Global reset and soft reset in mid-traffic
  class gmb_test_reset extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = env.build.line_card ? 12 * 256 : 6 * 256;
    endfunction

    task start_lines();
      for (int line = 0; line < env.build.num_lines; line++) begin
        env.write_frame(line, 9, (line == 2) ? 1280 : 0);
        env.write_teq(line, 0, taps_pass(), 16);
        env.write_gains(line);
        env.write_loading(line, 0, 9);
      end
      for (int line = 0; line < env.build.num_lines; line++) env.enable_line(line);
    endtask

    task body();
      int lines = env.build.num_lines;
      int victim = env.build.line_card ? 1 : 0;
      int rdata;
      bit slverr;
      longint write_cycle;

      for (int line = 0; line < lines; line++) begin
        env.channel(line, 9, (line == 2) ? 1280 : 0, line, 40.0);
        env.write_coefs_unity(line, 9);
      end
      start_lines();
      env.line_wr(0, env.regs.line_irq_enable, env.regs.line_irq_frame_applied);
      env.wait_dmp_symbols(0, 2);
      env.cycles(env.rng.range(100, 2000));
      if (env.vif.irq !== 1'b1)
        gmb_tb_log::error("irq low before reset with FRAME_APPLIED enabled");

      // Global reset with irq high, beats waiting and an APB read set up during reset
      env.vif.rst_n = 0;
      fork
        begin
          env.cycles(2);
          env.apb.transfer(0, env.regs.global_addr(env.regs.id), 0, 4'b0000, rdata, slverr, 1);
        end
      join_none
      env.cycles(4);
      env.afe.start_now(0);
      env.cycles(1);
      env.vif.rst_n = 1;
      while (env.state.in_reset) @(posedge env.vif.clk);
      @(posedge env.vif.clk);
      if (env.mon.first_cycle_afe != env.state.release_cycle)
        gmb_tb_log::error($sformatf(
                          "first AFE beat after global reset taken at edge %0d after rst_n rose, expected 3",
                          env.mon.first_cycle_afe - env.state.release_cycle + 3
                          ));
      // The first edge out of reset is the third after rst_n rises. A transfer begun in reset
      // completes at the fourth.
      if (env.mon.first_cycle_apb != env.state.release_cycle + 1)
        gmb_tb_log::error($sformatf(
                          "APB access begun in reset completed at edge %0d after rst_n rose, expected 4",
                          env.mon.first_cycle_apb - env.state.release_cycle + 3
                          ));
      while (env.apb.busy) @(negedge env.vif.clk);
      expect_field("ID read across reset", rdata, env.regs.id_value);

      // Back to traffic, coefficients and loading kept over reset
      start_lines();
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 2);

      // Soft reset with symbols in the buffer and in the FFT engine
      gmb_tb_cover::hit("soft_reset_in_traffic");
      env.fft.latency_min = 2000;
      env.fft.latency_max = 4000;
      env.fft.stall_from  = env.state.cycle;
      env.fft.stall_until = env.state.cycle + 11 * 700 / env.build.samples_per_beat;
      env.cycles(11 * 600 / env.build.samples_per_beat);
      env.hold_line(victim);
      env.mon.start_line_after_write = victim;
      env.mon.start_after_address = env.regs.line_addr(victim, env.regs.cmd);
      env.mon.first_cycle_line[victim] = -1;
      env.apb.write_expect(env.regs.line_addr(victim, env.regs.cmd), env.regs.cmd_soft_reset, 0,
                           "soft reset");
      write_cycle = env.state.cycle;
      env.apb.transfer(0, env.regs.line_addr(victim, env.regs.status), 0, 4'b0000, rdata, slverr,
                       1);
      if (env.state.cycle != write_cycle + 2)
        gmb_tb_log::error("the access after the soft reset did not complete two cycles later");
      if (env.mon.first_cycle_line[victim] != write_cycle + 1)
        gmb_tb_log::error($sformatf(
                          "first beat of line %0d after its soft reset taken %0d cycles later",
                          victim,
                          env.mon.first_cycle_line[victim] - write_cycle
                          ));
      expect_field("GEN after soft reset", (rdata >> env.regs.status_gen_shift) & 15, 1);
      env.fft.latency_min = 20;
      env.fft.latency_max = 300;
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 3);
    endtask
  endclass

  // Reset values, access types, refusals, strobes, two-word entries and interrupts
  class gmb_test_regs extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 300;
    endfunction

    task expect_refused(int addr, int data, string what);
      env.apb.write_expect(addr, data, 1, what);
    endtask

    task expect_accepted(int addr, int data, string what);
      env.apb.write_expect(addr, data, 0, what);
    endtask

    task read_all(int line);
      int value;
      int offsets[15] = '{
          env.regs.ctrl,
          env.regs.cmd,
          env.regs.frame,
          env.regs.offset,
          env.regs.teq,
          env.regs.slope,
          env.regs.vcxo,
          env.regs.load_swap,
          env.regs.status,
          env.regs.seq,
          env.regs.line_irq_status,
          env.regs.line_irq_enable,
          env.regs.drop_count,
          env.regs.sent_count,
          env.regs.stuff_refused_count
      };
      foreach (offsets[index]) env.line_rd(line, offsets[index], value);
    endtask

    task body();
      int lines = env.build.num_lines;
      int value;
      bit slverr;
      int global_offsets[12] = '{
          env.regs.id,
          env.regs.build_reg,
          env.regs.scratch,
          env.regs.global_irq_status,
          env.regs.global_irq_enable,
          env.regs.irq_lines,
          env.regs.desc_skipped_count,
          env.regs.sym_unmatched_count,
          env.regs.sym_short_count,
          env.regs.sym_long_count,
          env.regs.rec_missing_count,
          env.regs.afe_overrun_count
      };
      int read_only[5] = '{
          env.regs.status,
          env.regs.seq,
          env.regs.drop_count,
          env.regs.sent_count,
          env.regs.stuff_refused_count
      };

      // Reset values
      for (int line = 0; line < lines; line++) read_all(line);
      foreach (global_offsets[index]) env.global_rd(global_offsets[index], value);
      env.global_rd(env.regs.id, value);
      expect_field("ID", value, env.regs.id_value);
      env.global_rd(env.regs.build_reg, value);
      expect_field("BUILD lines", value & 7, lines);
      expect_field("BUILD log2 N_max", (value >> 8) & 31, env.build.log2n_max);
      expect_field("BUILD samples per beat", (value >> 16) & 3, env.build.samples_per_beat);
      expect_line_reg(0, env.regs.frame, env.build.log2n_max, "FRAME");

      // Read-write registers, whole words and single bytes
      for (int line = 0; line < lines; line++) begin
        expect_accepted(env.regs.line_addr(line, env.regs.slope), env.rng.word(), "SLOPE");
        env.line_rd(line, env.regs.slope, value);
        env.apb.transfer(1, env.regs.line_addr(line, env.regs.slope), env.rng.word(), 4'b0100,
                         value, slverr);
        env.line_rd(line, env.regs.slope, value);
        expect_accepted(env.regs.line_addr(line, env.regs.teq), env.rng.range(0, 31), "TEQ");
        env.line_rd(line, env.regs.teq, value);
        expect_accepted(env.regs.line_addr(line, env.regs.line_irq_enable), env.rng.word(),
                        "IRQ_ENABLE");
        env.line_rd(line, env.regs.line_irq_enable, value);
        expect_accepted(env.regs.line_addr(line, env.regs.line_irq_enable), 0, "IRQ_ENABLE");
      end
      expect_accepted(env.regs.global_addr(env.regs.scratch), 32'h1234_5678, "SCRATCH");
      env.apb.transfer(1, env.regs.global_addr(env.regs.scratch), 32'hA5A5_A5A5, 4'b1001, value,
                       slverr);
      env.global_rd(env.regs.scratch, value);
      expect_field("SCRATCH after a two-byte write", value, 32'hA534_56A5);

      // VCXO word follows the register while tracking is off
      for (int line = 0; line < lines; line++) begin
        int word = env.rng.range(-32768, 32767);
        expect_accepted(env.regs.line_addr(line, env.regs.vcxo), word & 32'hffff, "VCXO");
        env.cycles(8);
        if (env.vif.vcxo_word[line] !== 16'(word))
          gmb_tb_log::error($sformatf(
                            "vcxo_word of line %0d is 0x%04x after writing 0x%04x",
                            line,
                            env.vif.vcxo_word[line],
                            word & 32'hffff
                            ));
      end

      // Frame values out of range
      expect_refused(env.regs.line_addr(0, env.regs.frame), 8, "FRAME log2 N below 9");
      expect_refused(env.regs.line_addr(0, env.regs.frame), env.build.log2n_max + 1,
                     "FRAME log2 N above the build");
      expect_refused(env.regs.line_addr(0, env.regs.frame), 9 | (1281 << env.regs.frame_ce_shift),
                     "FRAME CE above 1280");
      expect_line_reg(0, env.regs.frame, env.build.log2n_max, "FRAME after refused writes");

      // Read-only registers refuse writes, write-only ones read as zero
      foreach (read_only[index])
        expect_refused(env.regs.line_addr(0, read_only[index]), -1,
                       "write to a read-only register");
      expect_refused(env.regs.global_addr(env.regs.id), 0, "write to ID");
      expect_refused(env.regs.global_addr(env.regs.build_reg), 0, "write to BUILD");
      expect_refused(env.regs.global_addr(env.regs.irq_lines), 0, "write to IRQ_LINES");
      expect_refused(env.regs.global_addr(env.regs.afe_overrun_count), 0, "write to a counter");
      expect_line_reg(0, env.regs.cmd, 0, "CMD read");
      expect_line_reg(0, env.regs.offset, 0, "OFFSET read");

      // Unmapped, unaligned and out-of-size addresses
      // Holes next to mapped words, so the addresses follow the header
      expect_refused(env.regs.line_addr(0, env.regs.seq + 4), 1, "unmapped line register");
      expect_refused(env.regs.line_addr(0, env.regs.stuff_refused_count + 4), 1,
                     "unmapped line register");
      expect_refused(env.regs.line_addr(0, env.regs.teq_bank0 - 4), 1, "unmapped line offset");
      expect_refused(env.regs.line_addr(0, env.regs.line_stride - 4), 1, "end of a line region");
      expect_refused(env.regs.line_addr(0, env.regs.feq_gain + 64), 1, "gain word 16");
      expect_refused(env.regs.line_addr(0, env.regs.load_bank0 + 4 * (env.build.n_max() / 16)), 1,
                     "loading word past the table");
      // The CPE reference window ends where the coefficients begin
      if (env.regs.ref_window + 4 * (env.build.n_max() / 2) < env.regs.fcoef)
        expect_refused(env.regs.line_addr(0, env.regs.ref_window + 4 * (env.build.n_max() / 2)), 1,
                       "reference word past the table");
      expect_refused(env.regs.line_addr(0, env.regs.fcoef + 4 * env.build.n_max()), 1,
                     "coefficient word past the table");
      expect_refused(env.regs.line_addr(0, env.regs.ctrl + 2), 1, "unaligned address");
      expect_refused(env.regs.global_addr(env.regs.scratch + 4), 1, "unmapped global register");
      expect_refused(env.regs.global_addr(env.regs.afe_overrun_count + 4), 1,
                     "unmapped global register");
      expect_refused(env.regs.global_addr(env.regs.line_stride), 1, "unmapped global offset");
      env.apb.read(env.regs.global_addr(env.regs.irq_lines + 4), value, slverr);
      if (!slverr) gmb_tb_log::error("read of an unmapped global register accepted");
      if (lines < 4) begin
        expect_refused(env.regs.line_addr(lines, env.regs.ctrl), 1, "line the build lacks");
        env.apb.read(env.regs.line_addr(lines, env.regs.status), value, slverr);
        if (!slverr) gmb_tb_log::error("read of a line the build lacks accepted");
      end

      // Full-word strobes on tables and commands
      env.apb.transfer(1, env.regs.line_addr(0, env.regs.teq_bank0), 5, 4'b0011, value, slverr);
      if (!slverr) gmb_tb_log::error("TEQ table write with PSTRB 0011 accepted");
      env.apb.transfer(1, env.regs.line_addr(0, env.regs.cmd), env.regs.cmd_slip, 4'b0001, value,
                       slverr);
      if (!slverr) gmb_tb_log::error("CMD write with PSTRB 0001 accepted");
      env.line_rd(0, env.regs.teq_bank0, value);

      // Two-word coefficient entries
      env.line_wr(0, env.regs.fcoef + 8 * 3, -12345);
      env.line_wr(0, env.regs.fcoef + 8 * 3 + 4,
                  (54321 & 32'hffffff) | (17 << env.regs.fcoef_exp_shift));
      env.line_wr(0, env.regs.fcoef + 8 * 7, 1000);
      env.line_wr(0, env.regs.fcoef + 8 * 7 + 4,
                  (-2000 & 32'hffffff) | (3 << env.regs.fcoef_exp_shift));
      env.line_rd(0, env.regs.fcoef + 8 * 3, value);
      expect_field("coefficient word 0 of tone 3", value, -12345);
      env.line_rd(0, env.regs.fcoef + 8 * 3 + 4, value);
      expect_field("coefficient word 1 of tone 3", value,
                   (54321 & 32'hffffff) | (17 << env.regs.fcoef_exp_shift));
      env.line_rd(0, env.regs.fcoef + 8 * 7 + 4, value);
      expect_field("word 1 alone returns the snapshot", value,
                   (54321 & 32'hffffff) | (17 << env.regs.fcoef_exp_shift));

      // Requests that meet, on a line enabled with its samples held back
      plain_line(0, 9, 0);
      write_reference(0, 9);
      env.line_wr(0, env.regs.line_irq_enable, env.regs.line_irq_frame_applied);
      env.enable_line(0);
      env.cycles(11 * 8);
      env.hold_line(0);
      env.fft.stall_from  = env.state.cycle;
      env.fft.stall_until = env.state.cycle + 1_000_000;
      check_requests();
      env.cycles(2000);
      env.check_irq_pin();
      env.line_rd(0, env.regs.line_irq_status, value);
      expect_field("FRAME_APPLIED after the first period", value & env.regs.line_irq_frame_applied,
                   env.regs.line_irq_frame_applied);
      if (env.vif.irq !== 1'b1) gmb_tb_log::error("irq low with FRAME_APPLIED enabled and set");
      env.line_wr(0, env.regs.line_irq_status, env.regs.line_irq_all);
      expect_line_reg(0, env.regs.line_irq_status, 0, "line IRQ_STATUS after clearing");
      env.cycles(2);
      env.check_irq_pin();
    endtask

    task check_requests();
      int cmd = env.regs.line_addr(0, env.regs.cmd);
      int value;

      expect_accepted(cmd, env.regs.cmd_slip, "slip");
      expect_refused(cmd, env.regs.cmd_slip, "slip while a slip is pending");
      expect_refused(cmd, env.regs.cmd_stuff, "stuff while a slip is pending");
      expect_accepted(cmd, env.regs.cmd_bank_switch, "bank switch");
      expect_refused(cmd, env.regs.cmd_bank_switch, "bank switch while one is pending");
      expect_refused(env.regs.line_addr(0, env.regs.teq_bank1), 7, "TEQ write while BANK_PENDING");
      expect_refused(env.regs.line_addr(0, env.regs.teq_bank0), 7, "TEQ write to the active bank");
      expect_accepted(env.regs.line_addr(0, env.regs.offset), 3, "offset");
      expect_refused(env.regs.line_addr(0, env.regs.offset), 4, "offset while one is pending");
      expect_accepted(cmd, env.regs.cmd_ref_send, "reference send");
      expect_refused(cmd, env.regs.cmd_ref_send, "reference send while one is pending");
      expect_refused(env.regs.line_addr(0, env.regs.ref_window), 1,
                     "reference write while REF_PENDING");
      expect_refused(env.regs.line_addr(0, env.regs.load_bank0), 0,
                     "loading write to the active bank");
      expect_accepted(env.regs.line_addr(0, env.regs.load_swap), 100, "loading swap");
      expect_refused(env.regs.line_addr(0, env.regs.load_swap), 101, "loading swap while armed");
      expect_refused(env.regs.line_addr(0, env.regs.load_bank1), 0,
                     "loading write to the inactive bank while armed");
      env.line_rd(0, env.regs.status, value);

      // The reference symbol leaves before the soft reset, so it is never cut
      env.fft.stall_until = 0;
      env.cycles(3000);

      // Coefficient writes are refused while the line adapts
      expect_accepted(env.regs.line_addr(0, env.regs.ctrl),
                      env.regs.ctrl_enable | env.regs.ctrl_adapt, "adapt on");
      expect_refused(env.regs.line_addr(0, env.regs.fcoef + 8 * 5), 9,
                     "coefficient while adapting");
      expect_refused(env.regs.line_addr(0, env.regs.fcoef + 8 * 5 + 4), 9,
                     "coefficient while adapting");
      expect_accepted(env.regs.line_addr(0, env.regs.ctrl), env.regs.ctrl_enable, "adapt off");

      // Soft reset with other bits set does the soft reset alone and clears the requests
      if (env.build.line_card) begin
        expect_accepted(env.regs.line_addr(1, env.regs.ctrl), env.regs.ctrl_enable,
                        "enable line 1");
        expect_refused(env.regs.line_addr(1, env.regs.cmd), env.regs.cmd_slip | env.regs.cmd_stuff,
                       "slip and stuff in one write");
      end
      expect_accepted(cmd, env.regs.cmd_soft_reset | env.regs.cmd_stuff, "soft reset with stuff");
      env.cycles(4);
      env.line_rd(0, env.regs.status, value);
      expect_field("GEN after soft reset", (value >> env.regs.status_gen_shift) & 15, 1);
      expect_field("STUFF_PENDING after soft reset", (value & env.regs.status_stuff_pending) != 0,
                   0);
      expect_field("SLIP_PENDING after soft reset", (value & env.regs.status_slip_pending) != 0, 0);
      expect_field("LOAD_ARMED after soft reset", (value & env.regs.status_load_armed) != 0, 0);
      expect_accepted(cmd, env.regs.cmd_slip, "slip after soft reset");
    endtask
  endclass

  // Every line's AFE at +200 ppm
  class gmb_test_rate extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 10 * 256;
    endfunction

    task body();
      int lines = env.build.num_lines;
      int value;
      for (int line = 0; line < lines; line++) begin
        gmb_vcxo_config(line, 100.0);
        plain_line(line, 9, (line % 2) ? 1280 : 0, line);
        env.line_wr(line, env.regs.vcxo, 10000);
      end
      env.cycles(10);
      for (int line = 0; line < lines; line++) begin
        env.afe.update_period(line);
        if (env.afe.period_q16[line] > 720800)
          gmb_tb_log::error($sformatf(
                            "line %0d beat period %0d/65536 cycles is not +200 ppm",
                            line,
                            env.afe.period_q16[line]
                            ));
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      for (int line = 0; line < lines; line++) env.wait_fft_symbols(line, 11);
      env.drain();
      env.global_rd(env.regs.afe_overrun_count, value);
      expect_field("AFE_OVERRUN_COUNT", value, 0);
      env.global_rd(env.regs.global_irq_status, value);
      expect_field("AFE_OVERRUN status", value & env.regs.global_irq_afe_overrun, 0);
      if (env.afe.refused_cycles != 0)
        gmb_tb_log::error(
            $sformatf("s_afe_tready low for %0d cycles with a beat waiting", env.afe.refused_cycles
            ));
    endtask
  endclass

  // Loading in TUSER against the bank that the symbol's sequence number selects
  class gmb_load_observer extends gmb_dmp_observer;
    int watched_line;
    int bits[2][];
    int first_target;
    int second_target;
    int third_from;
    int swapped_beats;
    int wrong_beats;

    function new(int line);
      watched_line = line;
      first_target = -1;
      second_target = -1;
      third_from = -1;
      swapped_beats = 0;
      wrong_beats = 0;
    endfunction

    function void beat(int line, int seq, int tuser, int zr, int zi, int er, int ei);
      int tone = (tuser >> 5) & 32'h1fff;
      int bank = 0;
      if (line != watched_line || seq < 0 || first_target < 0) return;
      if (seq >= first_target) bank = 1;
      if (second_target >= 0 && seq >= second_target) bank = 0;
      if (third_from >= 0 && seq >= third_from) bank = 1;
      if (bank == 1) begin
        swapped_beats++;
        if (tone == 0) gmb_tb_cover::hit("symbol_on_swapped_loading");
      end
      if ((tuser & 15) != bits[bank][tone]) begin
        wrong_beats++;
        if (wrong_beats < 10)
          gmb_tb_log::error($sformatf(
                            "line %0d seq %0d tone %0d loading %0d, bank %0d has %0d",
                            line,
                            seq,
                            tone,
                            tuser & 15,
                            bank,
                            bits[bank][tone]
                            ));
      end
    endfunction
  endclass

  // A 200-tone bit swap armed for a target symbol under traffic
  class gmb_test_load_swap extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 12 * 512;
    endfunction

    task body();
      int line = 0;
      int seq;
      int value;
      int changed[int];
      gmb_load_observer observer = new(line);
      env.channel(line, 10, 0, 1, 40.0);
      for (int b = 0; b < 16; b++) env.gain[line][b] = env.rng.range(40000, 90000);
      for (int tone = 1; tone < 511; tone++) env.bits[line][0][tone] = env.rng.range(1, 15);
      env.bits[line][1] = new[512] (env.bits[line][0]);
      while (changed.size() < 200) begin
        int tone = env.rng.range(0, 511);
        if (changed.exists(tone)) continue;
        changed[tone] = 1;
        env.bits[line][1][tone] = (env.bits[line][0][tone] + env.rng.range(1, 15)) % 16;
      end
      observer.bits[0] = env.bits[line][0];
      observer.bits[1] = env.bits[line][1];
      env.mon.observers.push_back(observer);
      env.setup_line(line, 10, 0, taps_pass(), 16, 0);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_load_swapped);
      if (env.build.line_card) begin
        plain_line(2, 9, 1280, 2);
        env.enable_line(2);
      end
      env.enable_line(line);
      env.wait_dmp_symbols(line, 2);

      // Inactive bank written under traffic, then the swap armed three symbols ahead
      env.write_loading(line, 1, 10);
      env.line_rd(line, env.regs.seq, seq);
      observer.first_target = (seq & 32'hffff) + 3;
      env.line_wr(line, env.regs.load_swap, observer.first_target);
      env.wait_dmp_symbols(line, 6);
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field("LOAD_SWAPPED after the swap", value & env.regs.line_irq_load_swapped,
                   env.regs.line_irq_load_swapped);
      env.line_wr(line, env.regs.line_irq_status, env.regs.line_irq_load_swapped);

      // And back to bank 0
      env.line_rd(line, env.regs.seq, seq);
      observer.second_target = (seq & 32'hffff) + 2;
      env.line_wr(line, env.regs.load_swap, observer.second_target);
      env.wait_dmp_symbols(line, 5);

      // A target already passed swaps at the line's next data symbol
      env.drain();
      expect_line_reg(line, env.regs.status, 0, "STATUS after swapping back");
      env.line_rd(line, env.regs.seq, seq);
      observer.third_from = seq & 32'hffff;
      env.line_wr(line, env.regs.load_swap, (seq - 5) & 32'hffff);
      gmb_tb_cover::hit("load_swap_target_passed");
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 3);

      env.drain();
      if (observer.swapped_beats == 0) gmb_tb_log::error("no demapper beat used the swapped bank");
      expect_line_reg(line, env.regs.status, env.regs.status_active_load_bank,
                      "STATUS after the third swap");
    endtask
  endclass

  // APB table traffic against the datapath's own use of the RAMs
  class gmb_test_tables extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 8 * 256 + 400;
    endfunction

    task body();
      int lines = env.build.num_lines;
      int value;
      for (int line = 0; line < lines; line++) begin
        plain_line(line, (line == 1) ? 10 : 9, (line == 2) ? 1280 : 0, line);
        write_reference(line, 9);
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      env.wait_dmp_symbols(0, 1);

      // Reads of every table, writes only where the datapath does not look
      for (int access = 0; access < 600; access ++) begin
        int line = env.rng.range(0, lines - 1);
        int kind = env.rng.range(0, 7);
        int tone = env.rng.range(0, 255);
        case (kind)
          0: begin
            env.line_rd(line, env.regs.fcoef + 8 * tone, value);
            env.line_rd(line, env.regs.fcoef + 8 * tone + 4, value);
          end
          1: env.line_rd(line, env.regs.load_bank0 + 4 * env.rng.range(0, 31), value);
          2: env.line_rd(line, env.regs.feq_gain + 4 * env.rng.range(0, 15), value);
          3: env.line_rd(line, env.regs.teq_bank0 + 4 * env.rng.range(0, 31), value);
          4: env.line_rd(line, env.regs.ref_window + 4 * env.rng.range(0, 255), value);
          5:
          env.line_wr(line, env.regs.teq_bank1 + 4 * env.rng.range(0, 31), env.rng.range(
                      -131072, 131071));
          6: env.line_wr(line, env.regs.load_bank1 + 4 * env.rng.range(0, 31), env.rng.word());
          default:
          env.line_wr(line, env.regs.ref_window + 4 * env.rng.range(0, 255), env.rng.word());
        endcase
      end
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 2);
    endtask
  endclass

  // Reference symbols between data symbols whose rotor slopes all differ
  class gmb_test_ref_slope extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 14 * 256;
    endfunction

    task body();
      int line = env.build.line_card ? 2 : 0;
      for (int other = 0; other < env.build.num_lines; other++) begin
        plain_line(other, 9, (other == line) ? 0 : 1280, other + 1);
        if (other == line) write_reference(line, 9);
      end
      for (int other = 0; other < env.build.num_lines; other++) env.enable_line(other);
      env.wait_dmp_symbols(line, 1);
      for (int symbol = 0; symbol < 14; symbol++) begin
        env.held_write(line, env.regs.slope, env.rng.word(), 0, "slope", 300);
        if (symbol % 4 == 1) env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
        gmb_tb_cover::hit("slope_changed_between_symbols");
        if (symbol % 3 == 2) env.command(line, env.regs.cmd_slip, 0, "slip");
        env.wait_dmp_symbols(line, 1);
      end
      if (env.mon.fft_ref_symbols[line] != 4)
        gmb_tb_log::error($sformatf(
                          "%0d reference symbols sent, expected 4", env.mon.fft_ref_symbols[line]));
    endtask
  endclass

  // N and CE changed on a running line
  class gmb_test_frame_change extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 3 * 256 + 3 * 512 + 3 * 1024;
    endfunction

    task body();
      int line = 0;
      env.channel(line, 11, 0, 3, 40.0);
      env.setup_line(line, 11, 0, taps_pass(), 16, 0);
      env.write_frame(line, 9, 0);
      if (env.build.line_card) begin
        plain_line(3, 10, 1280, 2);
        env.enable_line(3);
      end
      env.enable_line(line);
      env.wait_dmp_symbols(line, 3);
      gmb_tb_cover::hit("frame_changed_running");
      env.held_write(line, env.regs.frame, 10 | (64 << env.regs.frame_ce_shift), 0, "frame 1024");
      env.wait_dmp_symbols(line, 3);
      env.held_write(line, env.regs.frame, 11 | (1280 << env.regs.frame_ce_shift), 0, "frame 2048");
      env.wait_dmp_symbols(line, 3);
      env.held_write(line, env.regs.frame, 9 | (0 << env.regs.frame_ce_shift), 0, "frame 512");
      env.wait_dmp_symbols(line, 3);
    endtask
  endclass

  // Every line sends its own reference window, each line at its own N
  class gmb_test_ref_lines extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 8 * 256;
    endfunction

    task body();
      int lines = env.build.num_lines;
      int sizes[4] = '{13, 13, 12, 9};
      if (!env.build.line_card) sizes[0] = 14;
      for (int line = 0; line < lines; line++) begin
        env.channel(line, sizes[line], 0, line, 40.0);
        env.setup_line(line, sizes[line], 0, taps_pass(), 16, 0);
        write_reference(line, sizes[line]);
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 1);
      for (int line = 0; line < lines; line++)
        env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 1);
      env.drain();
      for (int line = 0; line < lines; line++) begin
        if (env.mon.fft_ref_symbols[line] != 1)
          gmb_tb_log::error(
              $sformatf(
              "line %0d sent %0d reference symbols, expected 1", line, env.mon.fft_ref_symbols[line]
              ));
        begin
          int value;
          env.line_rd(line, env.regs.seq, value);
          expect_field($sformatf("line %0d reference count", line),
                       (value >> env.regs.seq_ref_count_shift) & 32'hffff, 1);
        end
      end
    endtask
  endclass

  // The AFE beyond its contract: the input FIFO fills and the overrun is reported
  class gmb_test_overrun extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 6 * 256;
    endfunction

    task body();
      int value;
      plain_line(0, 9, 0);
      env.wr(env.regs.global_addr(env.regs.global_irq_enable), env.regs.global_irq_afe_overrun);
      env.enable_line(0);
      env.wait_dmp_symbols(0, 2);

      // A beat every cycle for two symbols
      env.hold_line(0);
      env.afe.min_spacing = 1;
      env.afe.forced_period_q16[0] = 65536;
      env.afe.start(0, 0);
      env.wait_fft_symbols(0, 2);
      env.hold_line(0);
      env.afe.min_spacing = 10;
      env.afe.forced_period_q16[0] = 0;
      env.afe.start(0, 0);
      env.wait_dmp_symbols(0, 2);

      env.drain();
      if (env.afe.refused_cycles == 0) gmb_tb_log::error("s_afe_tready never refused a beat");
      env.global_rd(env.regs.afe_overrun_count, value);
      if (value == 0) gmb_tb_log::error("AFE_OVERRUN_COUNT stayed 0 with the input FIFO full");
      env.global_rd(env.regs.global_irq_status, value);
      expect_field("AFE_OVERRUN status", value & env.regs.global_irq_afe_overrun,
                   env.regs.global_irq_afe_overrun);
      if (env.vif.irq !== 1'b1) gmb_tb_log::error("irq low with AFE_OVERRUN enabled and set");
      gmb_tb_cover::hit("afe_overrun");
    endtask
  endclass

  // Decisions and loading of one line from the first swapped symbol on
  class gmb_swap_observer extends gmb_dmp_observer;
    int watched_line;
    int first_swapped;
    int swapped_symbols;
    int decisions[16];
    int wrong_points;
    int wrong_loading;

    function new(int line);
      watched_line = line;
      first_swapped = -1;
      swapped_symbols = 0;
      wrong_points = 0;
      wrong_loading = 0;
      foreach (decisions[bits]) decisions[bits] = 0;
    endfunction

    function void beat(int line, int seq, int tuser, int zr, int zi, int er, int ei);
      int tone = (tuser >> 5) & 32'h1fff;
      int bits = tuser & 15;
      int tx_bits;
      int tx_re;
      int tx_im;
      if (line != watched_line || seq < 0 || first_swapped < 0 || seq < first_swapped) return;
      if ((tuser >> 4) & 1) return;
      if (tone == 0) swapped_symbols++;
      tx_bits = gmb_ch_tx_point(line, seq, tone, tx_re, tx_im);
      if (tx_bits != bits) begin
        wrong_loading++;
        if (wrong_loading <= 10)
          gmb_tb_log::error($sformatf(
                            "line %0d seq %0d tone %0d: loading %0d, transmitter used %0d",
                            line,
                            seq,
                            tone,
                            bits,
                            tx_bits
                            ));
      end
      if (bits == 0) return;
      decisions[bits]++;
      gmb_tb_cover::hit($sformatf("swapped_symbol_decision_bits_%0d", bits));

      // A saturated error hides the decision, which counts as wrong at this SNR
      if (zr - er != 1024 * tx_re || zi - ei != 1024 * tx_im) begin
        wrong_points++;
        if (wrong_points <= 10)
          gmb_tb_log::error($sformatf(
                            "line %0d seq %0d tone %0d (%0d bits): Z (%0d,%0d)/1024 E (%0d,%0d), transmitted (%0d,%0d)",
                            line,
                            seq,
                            tone,
                            bits,
                            zr,
                            zi,
                            er,
                            ei,
                            tx_re,
                            tx_im
                            ));
      end
    endfunction
  endclass

  // Bit swap at constant transmit power: GAIN[b] follows the loading, the coefficient does not
  class gmb_test_gain_swap extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 8 * 512;
    endfunction

    // Every third tone goes from 4 to 6 bits and the next one from 6 to 2
    function int loading(int tone, int half, bit swapped);
      if (tone < 1 || tone > half - 2) return 0;
      if (tone % 3 == 0) return swapped ? 6 : 4;
      if (tone % 3 == 1) return swapped ? 2 : 6;
      return 4;
    endfunction

    task body();
      int line = 0;
      int line_log2n = 10;
      int half = 1 << (line_log2n - 1);
      int seq;
      int target;
      int value;
      gmb_swap_observer observer = new(line);

      env.channel(line, line_log2n, 32, 1, 60.0);
      gmb_ch_constant_power(line, 1);
      for (int tone = 0; tone < half; tone++) begin
        env.bits[line][0][tone] = loading(tone, half, 0);
        env.bits[line][1][tone] = loading(tone, half, 1);
        gmb_ch_set_bits(line, tone, env.bits[line][0][tone]);
        gmb_ch_stage_bits(line, tone, env.bits[line][1][tone]);
      end
      for (int b = 0; b < 16; b++) begin
        int gain = gmb_ch_power_gain(b);
        env.gain[line][b] = (gain < 0) ? env.regs.gain_unity : gain;
      end
      env.setup_line(line, line_log2n, 32, taps_loaded(), 8, 1);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_load_swapped);
      env.mon.observers.push_back(observer);
      env.mon.decision_check[line] = 1;
      env.mon.decision_seq_base[line] = 0;
      if (env.build.line_card) begin
        plain_line(2, 9, 1280, 2);
        env.enable_line(2);
      end
      env.enable_line(line);
      env.wait_dmp_symbols(line, 2);

      // New loading into the inactive bank under traffic, armed three symbols ahead
      env.write_loading(line, 1, line_log2n);
      env.line_rd(line, env.regs.seq, seq);
      target = (seq & 32'hffff) + 3;
      gmb_ch_swap_at(line, target);
      observer.first_swapped = target;
      env.line_wr(line, env.regs.load_swap, target);
      while (observer.swapped_symbols < 3) @(negedge env.vif.clk);

      env.drain();
      expect_line_reg(line, env.regs.status, env.regs.status_active_load_bank,
                      "STATUS after the swap");
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field("LOAD_SWAPPED", value & env.regs.line_irq_load_swapped,
                   env.regs.line_irq_load_swapped);
      foreach (observer.decisions[bits])
        if (bits == 2 || bits == 4 || bits == 6) begin
          if (observer.decisions[bits] == 0)
            gmb_tb_log::error($sformatf("no %0d-bit decision after the swap was compared", bits));
        end else if (observer.decisions[bits] != 0) begin
          gmb_tb_log::error($sformatf("%0d-bit decisions after the swap", bits));
        end
      if (observer.wrong_points != 0)
        gmb_tb_log::error(
            $sformatf("%0d decisions after the swap are off their points", observer.wrong_points));
      if (env.mon.decisions == 0) gmb_tb_log::error("no decision was compared");
      if (env.mon.decision_errors != 0)
        gmb_tb_log::error($sformatf(
                          "%0d of %0d decisions differ from the transmitted points",
                          env.mon.decision_errors,
                          env.mon.decisions
                          ));
      if (gmb_ch_clip_count(line) != 0)
        gmb_tb_log::note($sformatf("%0d AFE samples clipped", gmb_ch_clip_count(line)));
      gmb_tb_log::note($sformatf(
                       "%0d decisions, %0d after the swap at seq %0d (2 bits %0d, 4 bits %0d, 6 bits %0d)",
                       env.mon.decisions,
                       observer.decisions[2] + observer.decisions[4] + observer.decisions[6],
                       target,
                       observer.decisions[2],
                       observer.decisions[4],
                       observer.decisions[6]
                       ));
    endtask
  endclass

  // A stuff at D = 0 is refused and leaves nothing pending
  class gmb_test_stuff_refused extends gmb_tb_test;
    int line;
    int period_cycles;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 10 * 256;
    endfunction

    function bit stuff_pending(int status);
      return (status & env.regs.status_stuff_pending) != 0;
    endfunction

    // STUFF_PENDING must clear at the first period start, so within one period and the FIFO
    task wait_stuff_applied(string what);
      int status;
      bit pending = 1;
      longint limit = env.state.cycle + period_cycles + 200;
      while (pending && env.state.cycle < limit) begin
        env.line_rd(line, env.regs.status, status);
        pending = stuff_pending(status);
      end
      if (pending) gmb_tb_log::error($sformatf("%s: STUFF_PENDING still set a period later", what));
      env.cycles(40);
    endtask

    // Stuff with the line held, pending until its samples resume
    task stuff(string what, int offset = -1);
      int status;
      env.hold_line(line);
      if (offset >= 0) env.line_wr(line, env.regs.offset, offset);
      env.apb.write_expect(env.regs.line_addr(line, env.regs.cmd), env.regs.cmd_stuff, 0, what);
      env.line_rd(line, env.regs.status, status);
      expect_field($sformatf("%s: STUFF_PENDING before the period start", what), stuff_pending(
                   status), 1);
      env.afe.start(line, 0);
      wait_stuff_applied(what);
    endtask

    task expect_refusals(string what, int count, bit irq_set);
      int value;
      expect_line_reg(line, env.regs.stuff_refused_count, count, $sformatf(
                      "STUFF_REFUSED_COUNT after %s", what));
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field($sformatf("STUFF_REFUSED after %s", what),
                   (value & env.regs.line_irq_stuff_refused) != 0, irq_set);
      expect_field($sformatf("irq after %s", what), env.vif.irq === 1'b1, irq_set);
    endtask

    task body();
      int status;
      line = env.build.line_card ? 3 : 0;
      period_cycles = 11 * (512 + 64) / env.build.samples_per_beat;
      plain_line(line, 9, 0, 1);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_stuff_refused);
      if (env.build.line_card) begin
        plain_line(1, 9, 0, 2);
        env.enable_line(1);
      end
      env.enable_line(line);
      env.wait_dmp_symbols(line, 2);

      // D = 0: refused, counted, and nothing left pending
      stuff("stuff at D = 0");
      expect_refusals("the first stuff at D = 0", 1, 1);
      env.line_wr(line, env.regs.line_irq_status, env.regs.line_irq_stuff_refused);
      gmb_tb_cover::hit("stuff_refused_at_d0");

      // A second request is accepted at once, and refused again at the period start
      stuff("second stuff at D = 0");
      expect_refusals("the second stuff at D = 0", 2, 1);
      env.line_wr(line, env.regs.line_irq_status, env.regs.line_irq_stuff_refused);
      env.wait_dmp_symbols(line, 1);

      // An offset at CE = 0 makes D = 3, so the stuff in the same period applies
      stuff("stuff with offset 3 at CE 0", 3);
      expect_refusals("a stuff with an offset", 2, 0);
      gmb_tb_cover::hit("stuff_with_offset_at_ce0");
      env.wait_dmp_symbols(line, 2);

      // Once CE > 0 the same line takes a stuff
      env.held_write(line, env.regs.frame, 9 | (64 << env.regs.frame_ce_shift), 0, "CE 64");
      env.ce[line] = 64;
      begin
        bit pending = 1;
        longint limit = env.state.cycle + 2 * period_cycles;
        while (pending && env.state.cycle < limit) begin
          env.line_rd(line, env.regs.status, status);
          pending = (status & env.regs.status_frame_pending) != 0;
        end
        expect_field("FRAME_PENDING", pending, 0);
      end
      stuff("stuff at CE 64");
      expect_refusals("a stuff at CE 64", 2, 0);
      gmb_tb_cover::hit("stuff_applied_after_refusal");
      env.wait_dmp_symbols(line, 3);

      env.drain();
      expect_line_reg(line, env.regs.stuff_refused_count, 2, "STUFF_REFUSED_COUNT at the end");
      if (env.build.line_card)
        expect_line_reg(1, env.regs.stuff_refused_count, 0, "STUFF_REFUSED_COUNT of line 1");
    endtask
  endclass

  // A pending TEQ bank switch locks both banks of its line until it has left the TEQ
  class gmb_test_bank_pending extends gmb_tb_test;
    int line;
    int period_cycles;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 8 * 256;
    endfunction

    function int bank_base(int bank);
      return (bank == 0) ? env.regs.teq_bank0 : env.regs.teq_bank1;
    endfunction

    task refuse_bank(int bank, string what);
      for (int tap = 0; tap < ModelTapsMax; tap++) begin
        int value = env.rng.range(-131072, 131071);
        env.apb.write_expect(env.regs.line_addr(line, bank_base(bank) + 4 * tap), value, 1, what);
      end
    endtask

    task check_bank(int bank, gmb_taps_t expected, string what);
      int value;
      for (int tap = 0; tap < ModelTapsMax; tap++) begin
        env.line_rd(line, bank_base(bank) + 4 * tap, value);
        if (value != expected[tap])
          gmb_tb_log::error($sformatf(
                            "%s: bank %0d tap %0d reads %0d, %0d was written before the switch",
                            what,
                            bank,
                            tap,
                            value,
                            expected[tap]
                            ));
      end
    endtask

    task wait_switch_passed(string what);
      int status;
      bit pending = 1;
      longint limit = env.state.cycle + period_cycles + 400;
      while (pending && env.state.cycle < limit) begin
        env.line_rd(line, env.regs.status, status);
        pending = (status & env.regs.status_bank_pending) != 0;
      end
      if (pending) gmb_tb_log::error($sformatf("%s: BANK_PENDING still set a period later", what));
    endtask

    task body();
      int status;
      int status_before;
      int status_after;
      int refused_pending = 0;
      int accepted_clear = 0;
      int raced = 0;
      bit slverr;
      longint limit;
      gmb_taps_t live;
      gmb_taps_t image;

      line = env.build.line_card ? 1 : 0;
      period_cycles = 11 * 512 / env.build.samples_per_beat;
      plain_line(line, 9, 0, 0);
      env.write_teq(line, 1, taps_other(), 16);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_bank_switched);
      if (env.build.line_card) begin
        plain_line(0, 9, 0, 1);
        plain_line(3, 9, 1280, 2);
        env.enable_line(0);
        env.enable_line(3);
      end

      // Disabled line: the pending switch refuses writes to both banks
      env.line_wr(line, env.regs.cmd, env.regs.cmd_bank_switch);
      env.line_rd(line, env.regs.status, status);
      expect_field("BANK_PENDING after the command", (status & env.regs.status_bank_pending) != 0,
                   1);
      expect_field("ACTIVE_BANK after the command", (status & env.regs.status_active_bank) != 0, 0);
      refuse_bank(0, "bank 0 of a disabled line while BANK_PENDING");
      refuse_bank(1, "bank 1 of a disabled line while BANK_PENDING");
      check_bank(0, taps_pass(), "disabled line");
      check_bank(1, taps_other(), "disabled line");
      gmb_tb_cover::hit("teq_write_refused_disabled_pending");

      // The first period after the enable runs on bank 1
      env.enable_line(line);
      wait_switch_passed("switch at enable");
      env.line_rd(line, env.regs.status, status);
      expect_field("ACTIVE_BANK after the switch at enable",
                   (status & env.regs.status_active_bank) != 0, 1);
      env.wait_dmp_symbols(line, 2);

      // New taps into bank 0 under traffic, then the switch back
      foreach (live[tap]) live[tap] = 0;
      live[0] = 57344;
      live[1] = -12288;
      live[3] = 6144;
      live[9] = -2048;
      for (int tap = 0; tap < ModelTapsMax; tap++)
        env.line_wr(line, env.regs.teq_bank0 + 4 * tap, live[tap]);
      image = taps_other();
      env.command(line, env.regs.cmd_bank_switch, 0, "bank switch under traffic");

      // Each write to bank 1 sits between two STATUS reads. Bank 0 is always refused.
      limit = env.state.cycle + 2 * period_cycles;
      while (accepted_clear < 8 && env.state.cycle < limit) begin
        int tap = env.rng.range(0, ModelTapsMax - 1);
        int value = env.rng.range(-131072, 131071);
        env.line_rd(line, env.regs.status, status_before);
        env.apb.write(env.regs.line_addr(line, env.regs.teq_bank1 + 4 * tap), value, slverr);
        env.line_rd(line, env.regs.status, status_after);
        if (!slverr) image[tap] = value;
        if ((status_before & env.regs.status_bank_pending) == 0) begin
          if (slverr) gmb_tb_log::error("bank 1 write refused after BANK_PENDING cleared");
          else accepted_clear++;
          if ((status_before & env.regs.status_active_bank) != 0)
            gmb_tb_log::error("ACTIVE_BANK still 1 with BANK_PENDING clear");
        end else if ((status_after & env.regs.status_bank_pending) != 0) begin
          if (!slverr) gmb_tb_log::error("bank 1 write accepted while BANK_PENDING");
          else refused_pending++;
          if ((status_after & env.regs.status_active_bank) == 0)
            gmb_tb_cover::hit("teq_write_refused_after_flip_before_teq");
        end else begin
          raced++;
          gmb_tb_cover::hit("teq_write_racing_bank_pending");
        end
        env.apb.write_expect(env.regs.line_addr(line, env.regs.teq_bank0 + 4 * tap), value, 1,
                             "bank 0 write around the switch");
      end
      gmb_tb_log::note($sformatf(
                       "bank 1 writes: %0d refused while pending, %0d accepted after, %0d racing",
                       refused_pending,
                       accepted_clear,
                       raced
                       ));
      if (refused_pending == 0) gmb_tb_log::error("no bank 1 write was made while BANK_PENDING");
      if (accepted_clear == 0) gmb_tb_log::error("BANK_PENDING never cleared under traffic");

      // The taps written before the switch are the ones in use
      env.wait_dmp_symbols(line, 3);
      check_bank(0, live, "after the switch");
      check_bank(1, image, "after the switch");
      refuse_bank(0, "bank 0, now active");

      env.drain();
      expect_line_reg(line, env.regs.status, 2 << env.regs.status_epoch_shift, "STATUS at the end");
    endtask
  endclass

  function automatic gmb_tb_test make_test(string name, gmb_tb_env env);
    gmb_test_smoke smoke;
    gmb_test_buffer_room buffer_room;
    gmb_test_sizes sizes;
    gmb_test_noise noise;
    gmb_test_slip_bank slip_bank;
    gmb_test_backpressure backpressure;
    gmb_test_fft_faults fft_faults;
    gmb_test_reset reset;
    gmb_test_regs regs;
    gmb_test_rate rate;
    gmb_test_load_swap load_swap;
    gmb_test_tables tables;
    gmb_test_ref_slope ref_slope;
    gmb_test_frame_change frame_change;
    gmb_test_ref_lines ref_lines;
    gmb_test_overrun overrun;
    gmb_test_gain_swap gain_swap;
    gmb_test_stuff_refused stuff_refused;
    gmb_test_bank_pending bank_pending;
    case (name)
      "gain_swap": begin
        gain_swap = new(env);
        return gain_swap;
      end
      "stuff_refused": begin
        stuff_refused = new(env);
        return stuff_refused;
      end
      "bank_pending": begin
        bank_pending = new(env);
        return bank_pending;
      end
      "overrun": begin
        overrun = new(env);
        return overrun;
      end
      "ref_lines": begin
        ref_lines = new(env);
        return ref_lines;
      end
      "tables": begin
        tables = new(env);
        return tables;
      end
      "ref_slope": begin
        ref_slope = new(env);
        return ref_slope;
      end
      "frame_change": begin
        frame_change = new(env);
        return frame_change;
      end
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "sizes": begin
        sizes = new(env);
        return sizes;
      end
      "noise": begin
        noise = new(env);
        return noise;
      end
      "slip_bank": begin
        slip_bank = new(env);
        return slip_bank;
      end
      "backpressure": begin
        backpressure = new(env);
        return backpressure;
      end
      "buffer_room": begin
        buffer_room = new(env);
        return buffer_room;
      end
      "fft_faults": begin
        fft_faults = new(env);
        return fft_faults;
      end
      "reset": begin
        reset = new(env);
        return reset;
      end
      "regs": begin
        regs = new(env);
        return regs;
      end
      "rate": begin
        rate = new(env);
        return rate;
      end
      "load_swap": begin
        load_swap = new(env);
        return load_swap;
      end
      default: return null;
    endcase
  endfunction

endpackage
