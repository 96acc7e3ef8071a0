// Line life-cycle tests: retraining, soft and global reset, table meetings, random configuration

package gmb_tb_lines_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;

  localparam int SeqMask = 32'hffff;

  // Data symbols of each line on m_fft, checked for gaps in the sequence number
  class gmb_lines_watch;
    gmb_vif_t    vif;
    gmb_tb_state state;
    bit          watched   [4];
    int          last_seq  [4];
    int          gaps      [4];
    int          symbols   [4];
    bit          in_symbol;

    function new(gmb_vif_t vif, gmb_tb_state state);
      this.vif   = vif;
      this.state = state;
      in_symbol  = 0;
      for (int line = 0; line < 4; line++) begin
        watched[line] = 0;
        last_seq[line] = -1;
        gaps[line] = 0;
        symbols[line] = 0;
      end
    endfunction

    function void watch(int line, bit on);
      watched[line]  = on;
      last_seq[line] = -1;
    endfunction

    function void first_beat(int line, int tuser);
      int seq = (tuser >> 5) & SeqMask;
      if (((tuser >> 25) & 1) != 0) return;
      symbols[line]++;
      if (watched[line] && last_seq[line] >= 0 && seq != ((last_seq[line] + 1) & SeqMask)) begin
        gaps[line]++;
        gmb_tb_log::error(
            $sformatf(
            "line %0d: data symbol %0d sent after %0d, a symbol was lost", line, seq, last_seq[line]
            ));
      end
      last_seq[line] = seq;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (state.in_reset) begin
          in_symbol = 0;
          for (int line = 0; line < 4; line++) last_seq[line] = -1;
          continue;
        end
        if (vif.m_fft_tvalid !== 1'b1 || vif.m_fft_tready !== 1'b1) continue;
        if (!in_symbol) first_beat(int'(vif.m_fft_tid), int'(vif.m_fft_tuser));
        in_symbol = vif.m_fft_tlast !== 1'b1;
      end
    endtask
  endclass

  virtual class gmb_lines_test extends gmb_train_test;
    gmb_lines_watch watch;
    int             drops_before[4];

    function new(gmb_tb_env env);
      super.new(env);
      watch = new(env.vif, env.state);
    endfunction

    task start_watch();
      fork
        watch.run();
      join_none
    endtask

    function int lines();
      return env.build.num_lines;
    endfunction

    task read_drops(int line, output int drops);
      env.line_rd(line, env.regs.drop_count, drops);
    endtask

    // A write whose outcome the model judges, away from the line's uncertain window
    task held_try(int line, int offset, int data, output bit slverr);
      bit was_running = env.afe.running[line];
      env.hold_line(line);
      env.apb.write(env.regs.line_addr(line, offset), data, slverr);
      if (was_running) env.afe.start(line, 0);
    endtask

    task expect_bits(int line, int offset, int mask, int wanted, string what);
      int value;
      env.line_rd(line, offset, value);
      if ((value & mask) != wanted)
        gmb_tb_log::error($sformatf(
                          "line %0d %s: 0x%08x under mask 0x%08x, expected 0x%08x",
                          line,
                          what,
                          value,
                          mask,
                          wanted
                          ));
    endtask

    // Drop count unchanged and no sequence gap on m_fft since the last snapshot
    task snapshot_drops();
      for (int line = 0; line < lines(); line++) read_drops(line, drops_before[line]);
    endtask

    task expect_no_drop(int line, string when);
      int drops;
      read_drops(line, drops);
      if (drops != drops_before[line])
        gmb_tb_log::error(
            $sformatf("line %0d dropped %0d symbol(s) %s", line, drops - drops_before[line], when));
      if (watch.gaps[line] != 0)
        gmb_tb_log::error(
            $sformatf("line %0d: %0d gap(s) in its data symbols %s", line, watch.gaps[line], when));
    endtask

    // Every sent data symbol of the line reached the demapper, at a quiescent point
    task expect_all_delivered(int line);
      if (env.mon.dmp_symbols[line] != env.mon.fft_symbols[line])
        gmb_tb_log::error($sformatf(
                          "line %0d: %0d data symbols sent, %0d reached the demapper",
                          line,
                          env.mon.fft_symbols[line],
                          env.mon.dmp_symbols[line]
                          ));
    endtask

    // No beat of the line on either stream for a while
    task wait_line_idle(int line, int quiet_cycles);
      int quiet = 0;
      while (quiet < quiet_cycles) begin
        int fft_count = env.mon.fft_symbols[line] + env.mon.fft_ref_symbols[line];
        longint dmp_count = env.mon.dmp_beats[line];
        env.cycles(100);
        if (fft_count == env.mon.fft_symbols[line] + env.mon.fft_ref_symbols[line] &&
            dmp_count == env.mon.dmp_beats[line])
          quiet += 100;
        else quiet = 0;
      end
    endtask
  endclass

  // One line retrained at N = 512 while the others keep running at N = 8,192
  class gmb_test_retrain_512 extends gmb_lines_test;
    localparam int LargeLog2n = 13;
    localparam int SmallLog2n = 9;
    localparam int SmallCe = 64;
    localparam int RetrainOffset = 37;
    localparam int SmallSymbols = 12;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = SmallSymbols * 256 + 4096;
    endfunction

    task body();
      int victim = lines() - 1;
      int ces[4] = '{1280, 640, 16, 0};
      int seq;
      int status;
      int epoch;
      int bystander_symbols[4];
      int retrain_irqs = env.regs.line_irq_bank_switched | env.regs.line_irq_offset_applied |
          env.regs.line_irq_frame_applied | env.regs.line_irq_load_swapped;

      for (int line = 0; line < lines(); line++) plain_line(line, LargeLog2n, ces[line], line);
      env.line_wr(victim, env.regs.line_irq_enable, retrain_irqs);
      for (int line = 0; line < lines(); line++) watch.watch(line, line != victim);
      start_watch();
      snapshot_drops();
      for (int line = 0; line < lines(); line++) env.enable_line(line);
      env.wait_dmp_symbols(victim, 2);
      for (int line = 0; line < lines(); line++) bystander_symbols[line] = watch.symbols[line];

      // Victim stopped and its last symbols through the FEQ before its tables change
      env.held_write(victim, env.regs.ctrl, 0, 0, "disable for retraining");
      wait_line_idle(victim, 20000);
      env.line_rd(victim, env.regs.status, status);
      epoch = (status >> env.regs.status_epoch_shift) & 15;

      // New frame, new TEQ bank with an offset, new gains, loading and coefficients
      gmb_tb_cover::hit("retrain_512_beside_8192");
      env.channel(victim, SmallLog2n, SmallCe, 2, 40.0);
      env.write_frame(victim, SmallLog2n, SmallCe);
      env.write_teq(victim, 1, taps_other(), 16);
      env.line_wr(victim, env.regs.offset, RetrainOffset);
      env.line_wr(victim, env.regs.cmd, env.regs.cmd_bank_switch);
      for (int b = 1; b < 16; b++) env.gain[victim][b] = env.rng.range(50000, 120000);
      env.write_gains(victim);
      for (int tone = 1; tone < (1 << (SmallLog2n - 1)) - 1; tone++)
        env.bits[victim][1][tone] = env.rng.range(1, 15);
      env.write_loading(victim, 1, SmallLog2n);
      env.write_coefs_channel(victim, SmallLog2n);
      env.line_rd(victim, env.regs.seq, seq);
      env.line_wr(victim, env.regs.load_swap, (seq + 1) & SeqMask);
      expect_bits(victim, env.regs.status,
                  env.regs.status_bank_pending | env.regs.status_offset_pending |
                      env.regs.status_frame_pending | env.regs.status_load_armed,
                  env.regs.status_bank_pending | env.regs.status_offset_pending |
                      env.regs.status_frame_pending | env.regs.status_load_armed,
                  "STATUS before the retrained line starts");

      env.enable_line(victim);
      env.wait_dmp_symbols(victim, SmallSymbols);
      expect_bits(victim, env.regs.status,
                  env.regs.status_active_bank | env.regs.status_active_load_bank |
                      env.regs.status_bank_pending | env.regs.status_offset_pending |
                      env.regs.status_frame_pending | env.regs.status_load_armed | (15 << env.regs.status_epoch_shift),
                  env.regs.status_active_bank | env.regs.status_active_load_bank |
                      (((epoch + 1) & 15) << env.regs.status_epoch_shift),
                  "STATUS after retraining");
      expect_bits(victim, env.regs.line_irq_status, retrain_irqs, retrain_irqs,
                  "IRQ_STATUS after retraining");

      // Each bystander finishes a symbol that overlapped the retraining
      for (int line = 0; line < lines(); line++) begin
        if (line == victim) continue;
        env.wait_fft_symbols(line, 1);
      end
      env.drain();
      for (int line = 0; line < lines(); line++) begin
        if (line == victim) continue;
        expect_no_drop(line, "while another line retrained");
        expect_all_delivered(line);
        if (watch.symbols[line] <= bystander_symbols[line])
          gmb_tb_log::error($sformatf("line %0d sent no symbol during the retraining", line));
      end
      if (env.mon.fft_symbols[victim] < SmallSymbols + 2)
        gmb_tb_log::error($sformatf(
                          "retrained line sent %0d data symbols", env.mon.fft_symbols[victim]));
    endtask
  endclass

  // Soft reset of each line alone in mid-traffic, with an access in the first cycle after it
  class gmb_test_soft_reset_each extends gmb_lines_test;
    localparam int SoftResetCeMax = 64;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = env.build.num_lines * 5 * 256;
    endfunction

    task reset_line(int victim, int round);
      int rdata;
      bit slverr;
      int drops_victim;
      int drops_after;
      int held_in_fft = 0;
      int period_cycles = 11 * (512 + SoftResetCeMax) / env.build.samples_per_beat;
      longint write_cycle;
      bit table_access = (round % 2) == 1;
      int access_addr = table_access ? env.regs.line_addr(
          victim, env.regs.fcoef + 8 * 3
      ) : env.regs.line_addr(
          victim, env.regs.status
      );

      for (int line = 0; line < lines(); line++) watch.watch(line, line != victim);
      snapshot_drops();
      read_drops(victim, drops_victim);

      // Symbols held in the FFT engine, then a stall of two periods leaves at least one
      // committed symbol of every line in the buffer. Four would drop, so the periods are kept
      // within an eighth of each other.
      env.fft.latency_min = 2000;
      env.fft.latency_max = 4000;
      env.wait_fft_symbols(victim, 1);
      env.fft.stall_from  = env.state.cycle;
      env.fft.stall_until = env.state.cycle + period_cycles * 22 / 10;
      env.cycles(period_cycles * 2);
      env.hold_line(victim);
      foreach (env.fft.waiting[index]) if (env.fft.waiting[index].line == victim) held_in_fft++;
      if (held_in_fft != 0) gmb_tb_cover::hit("soft_reset_symbol_in_fft_engine");

      env.mon.start_line_after_write = victim;
      env.mon.start_after_address = env.regs.line_addr(victim, env.regs.cmd);
      env.mon.first_cycle_line[victim] = -1;
      env.apb.write_expect(env.regs.line_addr(victim, env.regs.cmd), env.regs.cmd_soft_reset, 0,
                           "soft reset");
      write_cycle = env.state.cycle;
      env.apb.transfer(0, access_addr, 0, 4'b0000, rdata, slverr, 1);
      if (slverr)
        gmb_tb_log::error($sformatf("access after the soft reset of line %0d refused", victim));
      if (!table_access && env.state.cycle != write_cycle + 2)
        gmb_tb_log::error($sformatf(
                          "register access after the soft reset of line %0d ended %0d cycles later",
                          victim,
                          env.state.cycle - write_cycle
                          ));
      if (env.mon.first_cycle_line[victim] != write_cycle + 1)
        gmb_tb_log::error($sformatf(
                          "first beat of line %0d after its soft reset taken %0d cycles later",
                          victim,
                          env.mon.first_cycle_line[victim] - write_cycle
                          ));
      if (!table_access)
        expect_field($sformatf("line %0d GEN after its soft reset", victim),
                     (rdata >> env.regs.status_gen_shift) & 15, 1);
      gmb_tb_cover::hit(
          table_access ? "table_read_after_soft_reset" : "register_read_after_soft_reset");

      // The reset line runs again and the others never noticed
      env.fft.latency_min = 20;
      env.fft.latency_max = 300;
      env.wait_dmp_symbols(victim, 3);
      for (int line = 0; line < lines(); line++) if (line != victim) env.wait_dmp_symbols(line, 1);
      for (int line = 0; line < lines(); line++)
        if (line != victim) expect_no_drop(line, $sformatf("while line %0d was reset", victim));
      read_drops(victim, drops_after);
      if (drops_after == drops_victim)
        gmb_tb_log::error($sformatf("soft reset of line %0d in mid-symbol dropped nothing", victim
                          ));
      if (drops_after - drops_victim > 1) gmb_tb_cover::hit("soft_reset_flushed_committed");
      expect_bits(victim, env.regs.status, 15 << env.regs.status_gen_shift,
                  1 << env.regs.status_gen_shift, "GEN");
    endtask

    task body();
      int ces[4] = '{0, SoftResetCeMax, 16, 32};
      for (int line = 0; line < lines(); line++) plain_line(line, 9, ces[line], line);
      start_watch();
      for (int line = 0; line < lines(); line++) env.enable_line(line);
      for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 2);
      env.dmp.ready_percent = 60;
      for (int victim = 0; victim < lines(); victim++) reset_line(victim, victim);
    endtask
  endclass

  // Global reset with every line busy, then an access and a beat at the first accepting edge
  class gmb_test_global_reset_busy extends gmb_lines_test;
    localparam int Rounds = 2;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = (Rounds + 1) * env.build.num_lines * 2 * 256;
    endfunction

    task start_lines();
      int ces[4] = '{640, 0, 1280, 16};
      for (int line = 0; line < lines(); line++) begin
        env.write_frame(line, 9, ces[line]);
        env.write_teq(line, 0, taps_loaded(), 8);
        env.write_gains(line);
        env.write_loading(line, 0, 9);
      end
      for (int line = 0; line < lines(); line++) env.enable_line(line);
    endtask

    task reset_values();
      for (int line = 0; line < lines(); line++) begin
        expect_line_reg(line, env.regs.ctrl, 0, "CTRL after reset");
        expect_line_reg(line, env.regs.frame, env.build.log2n_max, "FRAME after reset");
        expect_line_reg(line, env.regs.status, 0, "STATUS after reset");
        expect_line_reg(line, env.regs.seq, 0, "SEQ after reset");
        expect_line_reg(line, env.regs.drop_count, 0, "DROP_COUNT after reset");
        expect_line_reg(line, env.regs.sent_count, 0, "SENT_COUNT after reset");
        expect_line_reg(line, env.regs.feq_gain + 4 * 4, env.regs.gain_unity,
                        "GAIN[4] after reset");
        expect_line_reg(line, env.regs.teq_bank0, 0, "bank 0 tap 0 after reset");
      end
    endtask

    task busy_reset(int round);
      int rdata;
      bit slverr;
      int access_line = round % lines();
      bit dmp_held = 0;
      int fft_held = 0;

      // Busy everywhere: the demapper stalled, so the FEQ holds a symbol, the FFT engine
      // fills and the buffer backs up. Round 1 also stalls the FFT input late in the wait.
      env.fft.latency_min = 1000;
      env.fft.latency_max = 3000;
      env.dmp.stall_from  = env.state.cycle;
      env.dmp.stall_until = env.state.cycle + 200000;
      if (round == 1) begin
        env.fft.stall_from  = env.state.cycle + 6000;
        env.fft.stall_until = env.state.cycle + 200000;
      end
      env.cycles(env.rng.range(8000, 12000));
      fft_held = env.fft.waiting.size() + env.fft.beat_re.size();
      for (int cycle = 0; cycle < 2000 && !dmp_held; cycle++) begin
        @(posedge env.vif.clk);
        dmp_held = env.vif.m_dmp_tvalid === 1'b1 && env.vif.m_dmp_tready !== 1'b1;
      end
      if (fft_held == 0 || !dmp_held)
        gmb_tb_log::error($sformatf(
                          "round %0d: not busy at reset (%0d beats and symbols in the FFT engine, demapper held %0b)",
                          round,
                          fft_held,
                          dmp_held
                          ));
      gmb_tb_cover::hit("global_reset_all_lines_busy");

      @(negedge env.vif.clk);
      #(env.rng.range(0, 1200));
      env.vif.rst_n = 0;
      env.cycles(env.rng.range(2, 6));
      for (int line = 0; line < lines(); line++) env.afe.start_now(line);
      env.vif.rst_n = 1;

      // Internal reset leaves at the second edge, the ports accept at the third
      @(posedge env.vif.clk);
      @(posedge env.vif.clk);
      @(negedge env.vif.clk);
      env.apb.transfer(0, env.regs.line_addr(access_line, env.regs.status), 0, 4'b0000, rdata,
                       slverr, 1);
      if (env.state.in_reset) gmb_tb_log::error("monitor still sees reset after the access");
      if (env.mon.first_cycle_afe != env.state.release_cycle)
        gmb_tb_log::error($sformatf(
                          "first AFE beat after reset taken at edge %0d after rst_n rose, expected 3",
                          env.mon.first_cycle_afe - env.state.release_cycle + 3
                          ));
      if (env.mon.first_cycle_apb != env.state.release_cycle + 1)
        gmb_tb_log::error($sformatf(
                          "APB access set up at edge 3 completed at edge %0d, expected 4",
                          env.mon.first_cycle_apb - env.state.release_cycle + 3
                          ));
      if (slverr) gmb_tb_log::error("first APB access after reset refused");
      expect_field("STATUS in the first access after reset", rdata, 0);

      env.fft.latency_min = 20;
      env.fft.latency_max = 300;
      env.fft.stall_until = 0;
      env.dmp.stall_until = 0;
      for (int line = 0; line < lines(); line++) env.afe.stop(line);
      while (!env.afe.idle()) @(negedge env.vif.clk);
      reset_values();
    endtask

    task body();
      for (int line = 0; line < lines(); line++) begin
        env.channel(line, 9, 0, line, 40.0);
        env.write_coefs_unity(line, 9);
      end
      for (int round = 0; round < Rounds; round++) begin
        start_lines();
        for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 2);
        busy_reset(round);
      end

      // Coefficients survive, registers are written again
      start_lines();
      for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 2);
    endtask
  endclass

  // APB accesses that meet the datapath on every shared table
  class gmb_test_table_meet extends gmb_lines_test;
    localparam int UsedBitsMax = 8;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = env.build.num_lines * 6 * 256 + 2000;
    endfunction

    function int cor_cfg0(int taps, int window, int delays);
      return taps | (window << env.regs.cor_cfg0_window_shift) |
          (delays << env.regs.cor_cfg0_delays_shift);
    endfunction

    function int bank_offset(int bank);
      return (bank == 0) ? env.regs.teq_bank0 : env.regs.teq_bank1;
    endfunction

    // Reference window against the framer sending the reference symbol
    task reference_send(int line);
      int value;
      int status;
      gmb_tb_cover::hit("ref_window_during_ref_send");
      env.fft.stall_from  = env.state.cycle;
      env.fft.stall_until = env.state.cycle + 3000;
      env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
      env.line_rd(line, env.regs.status, status);
      if ((status & env.regs.status_ref_pending) == 0)
        gmb_tb_log::error("REF_PENDING clear while the FFT input is stalled");
      expect_refused(line, env.regs.ref_window + 4 * 7, env.rng.word(),
                     "reference window write while REF_PENDING");
      for (int access = 0; access < 40; access ++) begin
        env.line_rd(line, env.regs.ref_window + 4 * env.rng.range(0, 255), value);
        for (int other = 0; other < lines(); other++) begin
          if (other == line) continue;
          env.line_wr(other, env.regs.ref_window + 4 * env.rng.range(0, 255), env.rng.word());
        end
      end
      wait_line_irq(line, env.regs.line_irq_ref_sent, "REF_SENT");
      env.line_wr(line, env.regs.line_irq_status, env.regs.line_irq_ref_sent);
    endtask

    // Coefficients rewritten with their own value under traffic, unused tones with new ones
    task coefficients(int line);
      int value;
      int half = 1 << (env.log2n[line] - 1);
      gmb_tb_cover::hit("coef_write_during_traffic");
      for (int tone = 0; tone < half; tone += 1) begin
        env.write_coef(line, tone, 65536, 0, 16);
        if (tone % 8 == 0) begin
          env.line_rd(line, env.regs.fcoef + 8 * env.rng.range(0, half - 1), value);
          env.line_rd(line, env.regs.fcoef + 8 * env.rng.range(0, half - 1) + 4, value);
        end
      end
      for (int write = 0; write < 32; write++)
        env.write_coef(line, env.rng.range(half, env.build.n_max() / 2 - 1), env.rng.range(
                       -131072, 131071), env.rng.range(-131072, 131071), env.rng.range(0, 40));
    endtask

    // A refused coefficient write while adapting leaves the staging register alone
    task adapting(int line);
      int half = 1 << (env.log2n[line] - 1);
      int spare = half + 5;
      int kept_word0 = env.rng.range(-131072, 131071);
      int value;
      gmb_tb_cover::hit("coef_write_refused_adapting");
      env.line_wr(line, env.regs.fcoef + 8 * spare, kept_word0);
      env.line_wr(line, env.regs.feq_adapt, 6);
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_adapt, 0, "ADAPT");
      env.wait_dmp_symbols(line, 1);
      expect_refused(line, env.regs.fcoef + 8 * 9, 12345, "coefficient word 0 while adapting");
      expect_refused(line, env.regs.fcoef + 8 * 9 + 4, 16 << env.regs.fcoef_exp_shift,
                     "coefficient word 1 while adapting");
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable, 0, "ADAPT cleared");
      wait_status(line, env.regs.status_coef_busy, 0, "COEF_BUSY clear");
      env.line_wr(line, env.regs.fcoef + 8 * spare + 4, 3 << env.regs.fcoef_exp_shift);
      env.line_rd(line, env.regs.fcoef + 8 * spare, value);
      expect_field("coefficient word 0 staged before the refused writes", value, sext(kept_word0, 18
                   ));
    endtask

    // Loading banks against the FEQ reading the active one
    task loading(int line);
      int value;
      int seq;
      int status;
      int active;
      gmb_tb_cover::hit("loading_write_during_traffic");
      env.line_rd(line, env.regs.status, status);
      active = (status & env.regs.status_active_load_bank) != 0;
      for (int word = 0; word < (1 << env.log2n[line]) / 16; word++) begin
        int tone_word = 0;
        for (int j = 0; j < 8; j++) tone_word |= env.rng.range(1, UsedBitsMax) << (4 * j);
        env.line_wr(line, (active ? env.regs.load_bank0 : env.regs.load_bank1) + 4 * word,
                    tone_word);
        env.line_rd(line, (active ? env.regs.load_bank1 : env.regs.load_bank0) + 4 * word, value);
      end
      expect_refused(line, (active ? env.regs.load_bank1 : env.regs.load_bank0) + 8, 0,
                     "active loading bank of an enabled line");
      env.line_rd(line, env.regs.seq, seq);
      env.line_wr(line, env.regs.load_swap, (seq + 2) & SeqMask);
      expect_refused(line, (active ? env.regs.load_bank0 : env.regs.load_bank1) + 4, 0,
                     "inactive loading bank while LOAD_ARMED");
      wait_line_irq(line, env.regs.line_irq_load_swapped, "LOAD_SWAPPED");
      env.line_wr(line, env.regs.line_irq_status, env.regs.line_irq_load_swapped);
    endtask

    // TEQ banks and gains, which the TEQ and the FEQ read every sample and tone
    task teq_and_gains(int line);
      int value;
      int status;
      int active;
      gmb_tb_cover::hit("teq_bank_write_during_traffic");
      env.line_rd(line, env.regs.status, status);
      active = (status & env.regs.status_active_bank) != 0;
      for (int tap = 0; tap < ModelTapsMax; tap++) begin
        env.line_wr(line, bank_offset(1 - active) + 4 * tap, taps_other() [tap]);
        env.line_rd(line, bank_offset(active) + 4 * tap, value);
      end
      expect_refused(line, bank_offset(active), 7, "active TEQ bank of an enabled line");
      env.command(line, env.regs.cmd_bank_switch, 0, "bank switch");
      expect_refused(line, bank_offset(active) + 4, 9, "TEQ bank write while BANK_PENDING");

      // Gains in use are written with their own value, because a new one would land on an
      // unknown tone. Loadings above UsedBitsMax are in no tone and take new values.
      for (int b = 0; b < 16; b++) begin
        env.line_rd(line, env.regs.feq_gain + 4 * b, value);
        if (b > UsedBitsMax) env.gain[line][b] = env.rng.range(20000, 120000);
        env.line_wr(line, env.regs.feq_gain + 4 * b, env.gain[line][b]);
      end
      wait_status(line, env.regs.status_bank_pending, 0, "BANK_PENDING clear");
    endtask

    // Correlation words read during a pass, written only when refused
    task correlation(int line);
      int value;
      gmb_tb_cover::hit("cor_window_during_pass");
      env.line_wr(line, env.regs.cor_cfg0, cor_cfg0(8, 16, 2));
      env.line_wr(line, env.regs.cor_cfg1, 1 << env.regs.cor_cfg1_shift_shift);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_cor_done);
      expect_accepted(line, env.regs.cor_cmd, env.regs.cor_cmd_start, "correlator start");
      expect_refused(line, env.regs.cor_table + 8 * 3, 1, "correlation word 0 during a pass");
      expect_refused(line, env.regs.cor_table + 8 * 3 + 4, 1, "correlation word 1 during a pass");
      for (int read = 0; read < 40; read++) begin
        int entry = env.rng.range(0, env.regs.cor_entries - 1);
        env.line_rd(line, env.regs.cor_table + 8 * entry, value);
        env.line_rd(line, env.regs.cor_table + 8 * entry + 4, value);
      end
      wait_line_irq(line, env.regs.line_irq_cor_done, "COR_DONE");
      for (int entry = 0; entry < 60; entry++) begin
        env.line_rd(line, env.regs.cor_table + 8 * entry, value);
        env.line_rd(line, env.regs.cor_table + 8 * entry + 4, value);
      end
    endtask

    task body();
      int cor_line = lines() - 1;
      for (int line = 0; line < lines(); line++) begin
        plain_line(line, (line == 1) ? 10 : 9, (line == cor_line) ? 0 : 640, line);
        write_reference(line, 10);
      end
      start_watch();
      for (int line = 0; line < lines(); line++) env.enable_line(line);
      for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 1);

      for (int line = 0; line < lines(); line++) begin
        reference_send(line);
        coefficients(line);
        loading(line);
        teq_and_gains(line);
      end
      correlation(cor_line);
      adapting(0);
      for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 1);
    endtask
  endclass

  // Random configuration sequences on every line at once, every symbol checked by the model
  class gmb_test_random_config extends gmb_lines_test;
    localparam int OperationsPerLine = 40;
    localparam int LargestLog2n = 10;

    int accepted;
    int refused;
    int done_lines;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = env.build.num_lines * 8 * 256;
      accepted = 0;
      refused = 0;
      done_lines = 0;
    endfunction

    function void count(bit slverr, string name);
      if (slverr) refused++;
      else accepted++;
      gmb_tb_cover::hit($sformatf("random_%s_%s", name, slverr ? "refused" : "accepted"));
    endfunction

    function int random_ce();
      int choices[5] = '{0, 16, 64, 640, 1280};
      return choices[env.rng.range(0, 4)];
    endfunction

    task operation(int line, int kind);
      int status;
      int seq;
      bit slverr;
      case (kind)
        0: begin
          held_try(line, env.regs.frame, env.rng.range(9, LargestLog2n
                   ) | (random_ce() << env.regs.frame_ce_shift), slverr);
          count(slverr, "frame");
        end
        1: begin
          held_try(line, env.regs.offset, env.rng.range(0, 300), slverr);
          count(slverr, "offset");
        end
        2: begin
          held_try(line, env.regs.cmd, env.regs.cmd_slip, slverr);
          count(slverr, "slip");
        end
        3: begin
          held_try(line, env.regs.cmd, env.regs.cmd_stuff, slverr);
          count(slverr, "stuff");
        end
        4: begin
          int taps [ModelTapsMax];
          int base;
          env.line_rd(line, env.regs.status, status);
          base = ((status & env.regs.status_active_bank) != 0) ? env.regs.teq_bank0 :
              env.regs.teq_bank1;
          foreach (taps[tap]) taps[tap] = (tap < 6) ? env.rng.range(-20000, 20000) : 0;
          taps[0] = env.rng.range(30000, 65536);
          for (int tap = 0; tap < ModelTapsMax; tap++) begin
            env.apb.write(env.regs.line_addr(line, base + 4 * tap), taps[tap], slverr);
            count(slverr, "teq_tap");
          end
          held_try(line, env.regs.cmd, env.regs.cmd_bank_switch, slverr);
          count(slverr, "bank_switch");
        end
        5: begin
          int base;
          env.line_rd(line, env.regs.status, status);
          base = ((status & env.regs.status_active_load_bank) != 0) ? env.regs.load_bank0 :
              env.regs.load_bank1;
          for (int word = 0; word < (1 << LargestLog2n) / 16; word++) begin
            int tone_word = 0;
            for (int j = 0; j < 8; j++) tone_word |= env.rng.range(0, 15) << (4 * j);
            env.apb.write(env.regs.line_addr(line, base + 4 * word), tone_word, slverr);
            count(slverr, "loading_word");
          end
          env.line_rd(line, env.regs.seq, seq);
          env.apb.write(env.regs.line_addr(line, env.regs.load_swap), (seq + env.rng.range(0, 3
                        )) & SeqMask, slverr);
          count(slverr, "load_swap");
        end
        6: begin
          held_try(line, env.regs.cmd, env.regs.cmd_soft_reset, slverr);
          count(slverr, "soft_reset");
        end
        7: begin
          env.line_rd(line, env.regs.ctrl, status);
          held_try(line, env.regs.ctrl, status ^ env.regs.ctrl_enable, slverr);
          count(slverr, (status & env.regs.ctrl_enable) ? "disable" : "enable");
        end
        8: begin
          held_try(line, env.regs.cmd, env.regs.cmd_ref_send, slverr);
          count(slverr, "ref_send");
        end
        default: begin
          held_try(line, env.regs.slope, env.rng.word(), slverr);
          count(slverr, "slope");
        end
      endcase
    endtask

    task line_sequence(int line);
      for (int step = 0; step < OperationsPerLine; step++) begin
        env.cycles(env.rng.range(500, 12000));
        operation(line, env.rng.range(0, 9));
      end
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable, 0, "final enable");
      done_lines++;
    endtask

    task body();
      // The channel model builds its extension from one symbol, so its own CE stays below N
      for (int line = 0; line < lines(); line++) begin
        int channel_ce = random_ce();
        if (channel_ce >= (1 << LargestLog2n)) channel_ce = 640;
        env.channel(line, LargestLog2n, channel_ce, line, 40.0);
        env.setup_line(line, LargestLog2n, channel_ce, taps_pass(), 16, 0);
        env.write_loading(line, 1, LargestLog2n);
        write_reference(line, LargestLog2n);
        env.write_frame(line, env.rng.range(9, LargestLog2n), env.ce[line]);
      end
      for (int line = 0; line < lines(); line++) env.enable_line(line);
      env.fft.ready_percent = 80;
      env.dmp.ready_percent = 70;
      for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 1);

      for (int line = 0; line < lines(); line++) begin
        automatic int sequence_line = line;
        fork
          line_sequence(sequence_line);
        join_none
      end
      while (done_lines < lines()) env.cycles(100);
      for (int line = 0; line < lines(); line++) env.wait_dmp_symbols(line, 2);
      gmb_tb_log::note(
          $sformatf("random configuration: %0d writes accepted, %0d refused", accepted, refused));
      if (accepted == 0) gmb_tb_log::error("no random configuration write was accepted");
    endtask
  endclass

  // TEQ bank writes in the first cycle after a disable, with the line's last samples still
  // behind the timing stage: the write waits for them, and the symbol they finish goes out
  // filtered with the old taps
  class gmb_test_teq_disable_write extends gmb_lines_test;
    localparam int Log2n = 9;
    localparam int Ce = 16;
    localparam int Symbols = 3;

    // A sample accepted within 32 cycles before the disable may or may not be taken, so 33 is
    // the first gap whose outcome the specification fixes. By then the line's samples have left
    // the TEQ, and the write is not held. A gap of 3 leaves samples in the TEQ and makes the hold
    // work. It relies on the input FIFO being empty, as its checker reports, so the last sample
    // is taken. Were it not, the model would report the lost symbol.
    localparam int SafeGap = 33;
    localparam int ShortGap = 3;
    localparam int HeldCyclesMax = 40;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 4 * (Symbols + 2) * 256;
    endfunction

    task one(int line, int bank, int tap, int value, int gap, string what);
      int period_beats = ((1 << Log2n) + Ce) / env.build.samples_per_beat;
      int base;
      int rdata;
      bit slverr;
      longint start;
      longint took;
      int active;

      env.line_rd(line, env.regs.status, active);
      active &= 1;
      env.write_teq(line, active, taps_pass(), 16);
      base = env.mon.afe_beats[line];
      env.line_wr(line, env.regs.ctrl, env.regs.ctrl_enable);
      env.afe.start(line);
      env.wait_fft_symbols(line, 1);
      base = env.mon.afe_beats[line] - (env.mon.afe_beats[line] - base) % period_beats;

      // Stop the line at the last kept sample of a symbol, then disable it once the timing stage
      // has taken every sample, and write the bank straight after
      while (env.mon.afe_beats[line] < base + Symbols * period_beats) @(negedge env.vif.clk);
      env.afe.stop(line);
      if (env.mon.afe_beats[line] != base + Symbols * period_beats)
        gmb_tb_log::error($sformatf("%s: line stopped %0d beats late", what,
                                    env.mon.afe_beats[line] - base - Symbols * period_beats));
      repeat (gap - 2) @(negedge env.vif.clk);
      env.apb.transfer(1, env.regs.line_addr(line, env.regs.ctrl), 0, 4'b1111, rdata, slverr, 1);
      if (slverr) gmb_tb_log::error({what, ": disable refused"});
      env.apb.table_cycles_max = HeldCyclesMax;
      start = env.state.cycle;
      env.apb.transfer(1, env.regs.line_addr(line, (bank == 0 ? env.regs.teq_bank0 :
                                                    env.regs.teq_bank1) + 4 * tap), value,
                       4'b1111, rdata, slverr, 1);
      took = env.state.cycle - start;
      env.apb.table_cycles_max = 20;
      if (slverr) gmb_tb_log::error({what, ": bank write after the disable refused"});
      gmb_tb_log::note($sformatf("%s: bank write completed %0d cycles after its setup phase",
                                 what, took));
      if (took > HeldCyclesMax)
        gmb_tb_log::error($sformatf("%s: bank write took %0d cycles, at most %0d allowed", what,
                                    took, HeldCyclesMax));
      env.teq_taps[line][tap] = value;

      // The symbol finished before the disable, then the new tap in a fresh run
      env.wait_fft_symbols(line, 1);
      env.drain();
      env.line_rd(line, env.regs.teq_bank0 + 4 * tap, rdata);
      env.line_rd(line, env.regs.teq_bank1 + 4 * tap, rdata);
      env.enable_line(line);
      env.wait_fft_symbols(line, 2);
      env.held_write(line, env.regs.ctrl, 0, 0, {what, ": disable"});
      env.drain();
    endtask

    task body();
      int line = env.build.line_card ? 1 : 0;
      plain_line(line, Log2n, Ce);
      bystanders(line);
      for (int index = 0; index < 2; index++) begin
        int gap = index == 0 ? SafeGap : ShortGap;
        string after = $sformatf(" %0d cycles after the last sample", gap);
        one(line, 0, 0, 0, gap, {"active bank, tap 0,", after});
        one(line, 0, 1, 40000 + index, gap, {"active bank, tap 1,", after});
        one(line, 1, 0, 12345 + index, gap, {"inactive bank,", after});
      end
      gmb_tb_cover::hit("teq_write_after_disable");
    endtask
  endclass

  function automatic gmb_tb_test make_lines_test(string name, gmb_tb_env env);
    gmb_test_retrain_512 retrain_512;
    gmb_test_teq_disable_write teq_disable_write;
    gmb_test_soft_reset_each soft_reset_each;
    gmb_test_global_reset_busy global_reset_busy;
    gmb_test_table_meet table_meet;
    gmb_test_random_config random_config;
    case (name)
      "retrain_512": begin
        retrain_512 = new(env);
        return retrain_512;
      end
      "soft_reset_each": begin
        soft_reset_each = new(env);
        return soft_reset_each;
      end
      "global_reset_busy": begin
        global_reset_busy = new(env);
        return global_reset_busy;
      end
      "table_meet": begin
        table_meet = new(env);
        return table_meet;
      end
      "random_config": begin
        random_config = new(env);
        return random_config;
      end
      "teq_disable_write": begin
        teq_disable_write = new(env);
        return teq_disable_write;
      end
      default: return null;
    endcase
  endfunction

endpackage
