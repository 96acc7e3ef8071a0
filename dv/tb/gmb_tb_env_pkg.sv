// Testbench environment: agents, line set-up, commands and the end-of-test check

package gmb_tb_env_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;

  // Samples accepted within this many cycles before a command may or may not see it
  localparam int CommandQuietCycles = 40;

  class gmb_tb_env;
    gmb_vif_t      vif;
    gmb_tb_build   build;
    gmb_tb_rng     rng;
    gmb_tb_state   state;
    gmb_tb_regs    regs;
    gmb_apb_master apb;
    gmb_afe_driver afe;
    gmb_fft_engine fft;
    gmb_dmp_sink   dmp;
    gmb_tb_monitor mon;

    string         test_name;
    int            seed;
    longint        max_cycles;

    // What the testbench programmed per line
    int            log2n      [4];
    int            ce         [4];
    int            teq_taps   [4] [ModelTapsMax];
    int            teq_shift  [4];
    int            gain       [4] [          16];
    int            bits       [4] [           2] [];
    int            active_load[4];

    function new(gmb_vif_t vif, bit line_card, string test_name, int seed);
      this.vif = vif;
      this.test_name = test_name;
      this.seed = seed;
      build = new(line_card);
      rng = new(longint'(seed) * 64'd1000003 + 64'd17);
      state = new();
      regs = new();
      apb = new(vif, rng, state, regs);
      afe = new(vif, rng, state, build);
      fft = new(vif, rng, state);
      dmp = new(vif, rng, state);
      mon = new(vif, state, build, fft, afe);
      max_cycles = 2_000_000;
      gmb_m_init(build.num_lines, build.log2n_max, build.samples_per_beat);
      for (int line = 0; line < 4; line++) begin
        log2n[line] = build.log2n_max;
        ce[line] = 0;
        teq_shift[line] = 16;
        active_load[line] = 0;
        gmb_vcxo_config(line, 0.0);
        for (int tap = 0; tap < ModelTapsMax; tap++) teq_taps[line][tap] = (tap == 0) ? 65536 : 0;
        for (int b = 0; b < 16; b++) gain[line][b] = 65536;
      end
    endfunction

    task start();
      apb.idle();
      fork
        mon.run();
        afe.run();
        fft.run();
        dmp.run();
      join_none
    endtask

    task cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    // Global reset, asserted at a random point of a cycle
    task global_reset(int hold_cycles = 4);
      afe.leave_quiescent();
      @(negedge vif.clk);
      #(rng.range(0, 1200));
      vif.rst_n = 0;
      repeat (hold_cycles) @(negedge vif.clk);
      vif.rst_n = 1;
      while (state.in_reset) @(posedge vif.clk);
      @(negedge vif.clk);
    endtask

    // Register access helpers
    task wr(int addr, int data);
      bit slverr;
      apb.write(addr, data, slverr);
      if (slverr) gmb_tb_log::error($sformatf("write 0x%08x to 0x%06x refused", data, addr));
    endtask

    task rd(int addr, output int data);
      apb.read_ok(addr, data);
    endtask

    task line_wr(int line, int offset, int data);
      wr(regs.line_addr(line, offset), data);
    endtask

    task line_rd(int line, int offset, output int data);
      rd(regs.line_addr(line, offset), data);
    endtask

    task global_rd(int offset, output int data);
      rd(regs.global_addr(offset), data);
    endtask

    // Channel and default loading of one line
    function void channel(int line, int line_log2n, int line_ce, int loop_id, real snr_db);
      int half = 1 << (line_log2n - 1);
      gmb_ch_config(line, line_log2n, line_ce, loop_id, snr_db, seed * 7 + line);
      for (int bank = 0; bank < 2; bank++) begin
        bits[line][bank] = new[half];
        for (int tone = 0; tone < half; tone++)
        bits[line][bank][tone] = (tone >= 1 && tone <= half - 2) ? 4 : 0;
      end
    endfunction

    task write_frame(int line, int line_log2n, int line_ce);
      log2n[line] = line_log2n;
      ce[line] = line_ce;
      line_wr(line, regs.frame, line_log2n | (line_ce << regs.frame_ce_shift));
    endtask

    task write_teq(int line, int bank, int taps[ModelTapsMax], int shift);
      int base = (bank == 0) ? regs.teq_bank0 : regs.teq_bank1;
      for (int tap = 0; tap < ModelTapsMax; tap++) begin
        line_wr(line, base + 4 * tap, taps[tap]);
        teq_taps[line][tap] = taps[tap];
      end
      line_wr(line, regs.teq, shift);
      teq_shift[line] = shift;
    endtask

    task write_gains(int line);
      for (int b = 0; b < 16; b++) line_wr(line, regs.feq_gain + 4 * b, gain[line][b] & 32'h3ffff);
    endtask

    // Loading table words of the tones of the line's N
    task write_loading(int line, int bank, int line_log2n);
      int base = (bank == 0) ? regs.load_bank0 : regs.load_bank1;
      int half = 1 << (line_log2n - 1);
      for (int word = 0; word < half / 8; word++) begin
        int value = 0;
        for (int j = 0; j < 8; j++) value |= (bits[line][bank][8*word+j] & 15) << (4 * j);
        line_wr(line, base + 4 * word, value);
      end
    endtask

    task write_coef(int line, int tone, int cr, int ci, int e);
      int word0 = regs.fcoef + 8 * tone;
      line_wr(line, word0, cr);
      line_wr(line, word0 + 4, (ci & 32'h00ff_ffff) | ((e & 32'h3f) << regs.fcoef_exp_shift));
    endtask

    task write_coefs_unity(int line, int line_log2n);
      for (int tone = 0; tone < (1 << (line_log2n - 1)); tone++)
        write_coef(line, tone, 65536, 0, 16);
    endtask

    // Coefficients that map the channel's tones onto the grid, through the line's TEQ
    task write_coefs_channel(int line, int line_log2n);
      int taps[ModelTapsMax];
      for (int tap = 0; tap < ModelTapsMax; tap++) taps[tap] = teq_taps[line][tap];
      for (int tone = 0; tone < (1 << (line_log2n - 1)); tone++) begin
        int cr;
        int ci;
        int e;
        gmb_ch_feq_coef(line, tone, taps, teq_shift[line], cr, ci, e);
        write_coef(line, tone, cr, ci, e);
      end
    endtask

    // A disabled line made ready to run: frame, TEQ bank 0, gains, loading bank 0, coefficients
    task setup_line(int line, int line_log2n, int line_ce, int taps[ModelTapsMax], int shift,
                    bit channel_coefs);
      write_frame(line, line_log2n, line_ce);
      write_teq(line, 0, taps, shift);
      write_gains(line);
      write_loading(line, active_load[line], line_log2n);
      if (channel_coefs) write_coefs_channel(line, line_log2n);
      else write_coefs_unity(line, line_log2n);
    endtask

    // Enable with the line's samples held back, so its first period starts at a known sample
    task enable_line(int line, int ctrl_extra = 0);
      hold_line(line);
      line_wr(line, regs.ctrl, regs.ctrl_enable | ctrl_extra);
      afe.start(line);
    endtask

    task hold_line(int line, int quiet = CommandQuietCycles);
      afe.stop(line);
      while (afe.pending_of(line) != 0) @(negedge vif.clk);
      cycles(quiet);
    endtask

    // A command away from the timing stage's uncertain window, so its period is fixed
    task command(int line, int cmd_bits, bit refused = 0, string what = "command");
      bit was_running = afe.running[line];
      if (cmd_bits & regs.cmd_slip) gmb_tb_cover::hit("cmd_slip");
      if (cmd_bits & regs.cmd_stuff) gmb_tb_cover::hit("cmd_stuff");
      if (cmd_bits & regs.cmd_bank_switch) gmb_tb_cover::hit("cmd_bank_switch");
      if (cmd_bits & regs.cmd_ref_send) gmb_tb_cover::hit("cmd_ref_send");
      if (cmd_bits & regs.cmd_soft_reset) gmb_tb_cover::hit("cmd_soft_reset");
      hold_line(line);
      apb.write_expect(regs.line_addr(line, regs.cmd), cmd_bits, refused, what);
      if (was_running) afe.start(line, 0);
    endtask

    task held_write(int line, int offset, int data, bit refused = 0, string what = "write",
                    int quiet = CommandQuietCycles);
      bit was_running = afe.running[line];
      hold_line(line, quiet);
      apb.write_expect(regs.line_addr(line, offset), data, refused, what);
      if (was_running) afe.start(line, 0);
    endtask

    task wait_fft_symbols(int line, int count);
      int target = mon.fft_symbols[line] + count;
      while (mon.fft_symbols[line] < target) @(negedge vif.clk);
    endtask

    task wait_dmp_symbols(int line, int count);
      int target = mon.dmp_symbols[line] + count;
      while (mon.dmp_symbols[line] < target) @(negedge vif.clk);
    endtask

    // Sources stopped, stalls lifted, every stream idle for a while
    task drain();
      longint quiet = 0;
      longint fft_beats;
      longint ret_beats;
      longint dmp_beats;
      for (int line = 0; line < 4; line++) afe.stop(line);
      fft.stall_until   = 0;
      fft.ready_percent = 100;
      fft.valid_percent = 100;
      fft.latency_max   = fft.latency_min + 10;
      dmp.stall_until   = 0;
      dmp.ready_percent = 100;
      while (!afe.idle()) @(negedge vif.clk);
      while (quiet < 3000) begin
        fft_beats = mon.fft_beats;
        ret_beats = mon.ret_beats;
        dmp_beats = total_dmp_beats();
        @(negedge vif.clk);
        if (fft_beats == mon.fft_beats && ret_beats == mon.ret_beats &&
            dmp_beats == total_dmp_beats() && fft.idle())
          quiet++;
        else quiet = 0;
      end
      gmb_m_quiescent(1);
      afe.quiescent = 1;
    endtask

    function longint total_dmp_beats();
      longint total = 0;
      for (int line = 0; line < 4; line++) total += mon.dmp_beats[line];
      return total;
    endfunction

    // IRQ pin against the status and enable registers, at a quiescent point
    task check_irq_pin();
      int status;
      int enable;
      int lines;
      bit expected = 0;
      int expected_lines = 0;
      for (int line = 0; line < build.num_lines; line++) begin
        line_rd(line, regs.line_irq_status, status);
        line_rd(line, regs.line_irq_enable, enable);
        if ((status & enable) != 0) begin
          expected = 1;
          expected_lines |= 1 << line;
        end
      end
      global_rd(regs.global_irq_status, status);
      global_rd(regs.global_irq_enable, enable);
      if ((status & enable) != 0) expected = 1;
      global_rd(regs.irq_lines, lines);
      if (lines != expected_lines)
        gmb_tb_log::error($sformatf(
                          "IRQ_LINES 0x%0x, status and enable give 0x%0x", lines, expected_lines));
      if (vif.irq !== expected)
        gmb_tb_log::error($sformatf("irq pin %b, status and enable give %b", vif.irq, expected));
    endtask

    // End of test: drain, read the counters, final model check and the one result line
    task finish(int min_checks);
      int drops[ModelLinesMax];
      int value;
      int final_errors;
      int checks;
      string reason = "";
      drain();
      for (int line = 0; line < ModelLinesMax; line++) drops[line] = 0;
      for (int line = 0; line < build.num_lines; line++) begin
        line_rd(line, regs.drop_count, drops[line]);
        line_rd(line, regs.sent_count, value);
        line_rd(line, regs.stuff_refused_count, value);
        line_rd(line, regs.status, value);
        line_rd(line, regs.seq, value);
      end
      global_rd(regs.desc_skipped_count, value);
      global_rd(regs.sym_unmatched_count, value);
      global_rd(regs.sym_short_count, value);
      global_rd(regs.sym_long_count, value);
      global_rd(regs.rec_missing_count, value);
      global_rd(regs.afe_overrun_count, value);
      for (int line = 0; line < build.num_lines; line++) begin
        if (drops[line] != 0) gmb_tb_cover::hit("symbols_dropped");
        if (afe.running[line] || mon.afe_beats[line] != 0)
          gmb_tb_cover::hit($sformatf("line_%0d_traffic", line));
      end
      check_irq_pin();
      for (int line = 0; line < build.num_lines; line++)
        gmb_tb_log::note($sformatf(
                         "line %0d: %0d AFE beats, %0d data and %0d reference symbols out, %0d demapper symbols",
                         line,
                         mon.afe_beats[line],
                         mon.fft_symbols[line],
                         mon.fft_ref_symbols[line],
                         mon.dmp_symbols[line]
                         ));
      gmb_tb_log::note($sformatf(
                       "%0d APB transfers, %0d FFT-out beats, %0d FFT-return beats",
                       mon.apb_transfers,
                       mon.fft_beats,
                       mon.ret_beats
                       ));
      final_errors = gmb_m_final(drops);
      checks = gmb_m_checks();

      if (regs.missing != 0) reason = "register names missing from the header";
      else if (final_errors != 0)
        reason = $sformatf("model final check: %0d error(s)", final_errors);
      else if (mon.model_errors != 0)
        reason = $sformatf("model: %0d mismatch(es)", mon.model_errors);
      else if (gmb_tb_log::errors != 0)
        reason = $sformatf(
            "%0d testbench error(s), first: %s", gmb_tb_log::errors, gmb_tb_log::first_error
        );
      else if (checks < min_checks)
        reason = $sformatf("only %0d model checks, at least %0d needed", checks, min_checks);
      gmb_tb_cover::report();
      report(reason, checks);
    endtask

    function void report(string reason, int checks);
      if (reason == "") begin
        $display("GMB-RESULT PASS %s checks=%0d", test_name, checks);
        $finish;
      end else begin
        $display("GMB-RESULT FAIL %s %s", test_name, reason);
        $fatal(1, "test %s failed", test_name);
      end
    endfunction
  endclass

endpackage
