// Top-level tests of FEQ training, adaptation, error power and the correlator

package gmb_tb_train_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;

  // FEQ_SCALE of 2^-8 (M = 2^15, F = -7). The source sends a point P as a tone of 1024 H P and
  // its reference tone is X = 256 x 1024 T, so C = 2^-8 X / (1024 H T) = 1 / H, which puts the
  // received tones on the grid with its 10 fraction bits.
  localparam int TrainMantissa = 32768;
  localparam int TrainExponent = -7;

  // The six-tap loop's notch (-21 dB near 0.156 of the sample rate) leaves a 16-QAM tone about
  // 19 dB at 45 dB, where it misses now and then. Decisions are compared at 60 dB, and only once
  // every loaded tone keeps 7 standard deviations to its nearest boundary.
  localparam real TrainSnrDb = 60.0;
  localparam real DecisionMargin = 7.0;
  localparam int TrainSymbolsLog2 = 2;

  // Mean error power of the loaded tones in every demapper symbol of one line
  class gmb_error_observer extends gmb_dmp_observer;
    int  watched_line;
    int  last_tone;
    real symbol_power [$];
    real sum;
    int  tones;

    function new(int line, int half);
      watched_line = line;
      last_tone = half - 1;
      sum = 0.0;
      tones = 0;
    endfunction

    function void beat(int line, int seq, int tuser, int zr, int zi, int er, int ei);
      if (line != watched_line) return;
      if ((tuser & 15) != 0) begin
        sum += real'(er) * real'(er) + real'(ei) * real'(ei);
        tones++;
      end
      if (((tuser >> 5) & 32'h1fff) != last_tone) return;
      if (tones > 0) symbol_power.push_back(sum / tones);
      sum   = 0.0;
      tones = 0;
    endfunction
  endclass

  virtual class gmb_train_test extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
    endfunction

    // A line fed by the training source, its reference window holding the training symbol
    task training_line(int line, int line_log2n, int line_ce, int loop_id, real snr_db);
      env.channel(line, line_log2n, line_ce, 0, 40.0);
      gmb_trn_config(line, line_log2n, line_ce, loop_id, snr_db, env.seed * 11 + line);
      env.afe.training_source[line] = 1;
      env.setup_line(line, line_log2n, line_ce, taps_pass(), 16, 0);
      for (int word = 0; word < (1 << (line_log2n - 1)); word++)
        env.line_wr(line, env.regs.ref_window + 4 * word, gmb_trn_ref_word(line, word));
    endtask

    task write_training(int line, int log2_symbols, int epoch);
      env.line_wr(line, env.regs.feq_train,
                  log2_symbols | (epoch << env.regs.feq_train_epoch_shift));
      env.line_wr(line, env.regs.feq_scale,
                  TrainMantissa | ((TrainExponent & 63) << env.regs.feq_scale_exponent_shift));
    endtask

    // Poll a register until the masked bits read as wanted
    task wait_bits(int addr, int mask, int wanted, string what, int limit = 2_000_000);
      int value;
      longint start = env.state.cycle;
      forever begin
        env.rd(addr, value);
        if ((value & mask) == wanted) return;
        if (env.state.cycle - start > limit) begin
          gmb_tb_log::error($sformatf("%s not seen within %0d cycles", what, limit));
          return;
        end
        env.cycles(500);
      end
    endtask

    task wait_status(int line, int mask, int wanted, string what);
      wait_bits(env.regs.line_addr(line, env.regs.status), mask, wanted, what);
    endtask

    task wait_line_irq(int line, int mask, string what);
      wait_bits(env.regs.line_addr(line, env.regs.line_irq_status), mask, mask, what);
    endtask

    // Whole entries, low word first, each checked by the model
    task read_coefficients(int line, int line_log2n);
      int value;
      for (int tone = 0; tone < (1 << (line_log2n - 1)); tone++) begin
        env.line_rd(line, env.regs.fcoef + 8 * tone, value);
        env.line_rd(line, env.regs.fcoef + 8 * tone + 4, value);
      end
    endtask

    task read_pair(int line, int tone, int pair, output longint value);
      int low;
      int high;
      env.line_rd(line, env.regs.facc + 16 * tone + 8 * pair, low);
      env.line_rd(line, env.regs.facc + 16 * tone + 8 * pair + 4, high);
      value = {high, low};
    endtask

    task expect_refused(int line, int offset, int data, string what);
      env.apb.write_expect(env.regs.line_addr(line, offset), data, 1, what);
    endtask

    task expect_accepted(int line, int offset, int data, string what);
      env.apb.write_expect(env.regs.line_addr(line, offset), data, 0, what);
    endtask

    task bystanders(int busy_line);
      if (!env.build.line_card) return;
      for (int other = 0; other < env.build.num_lines; other++) begin
        if (other == busy_line || other == 3) continue;
        plain_line(other, 9, (other == 0) ? 1280 : 0, other + 1);
        env.enable_line(other);
      end
    endtask
  endclass

  // Training end to end: average, reference symbol between data symbols,
  // initial coefficients read back, then decisions on the transmitted points
  class gmb_test_feq_train extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 3000;
    endfunction

    task segment(int line, int line_log2n, bit first);
      int  value;
      int  half = 1 << (line_log2n - 1);
      int  worst_tone;
      real margin;
      if (!first) env.global_reset(4);
      training_line(line, line_log2n, 16, 2, TrainSnrDb);
      write_training(line, TrainSymbolsLog2, 0);

      // Stimulus must leave room for exact decisions
      margin = gmb_trn_decision_margin(line, TrainSymbolsLog2, worst_tone);
      gmb_tb_log::note($sformatf(
                       "N = %0d: worst loaded tone %0d is %0.1f standard deviations from a boundary",
                       2 * half,
                       worst_tone,
                       margin
                       ));
      if (margin < DecisionMargin)
        gmb_tb_log::error($sformatf(
                          "tone %0d keeps only %0.1f standard deviations, %0.1f are needed",
                          worst_tone,
                          margin,
                          DecisionMargin
                          ));
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_train_done);
      bystanders(line);
      expect_accepted(line, env.regs.cmd, env.regs.cmd_train_start, "training start");
      env.enable_line(line);

      // Average of four symbols, then the coefficients belong to the FEQ
      wait_status(line, env.regs.status_train_averaged, env.regs.status_train_averaged,
                  "TRAIN_AVERAGED");
      gmb_trn_data(line, 1);
      env.drain();
      env.line_rd(line, env.regs.status, value);
      expect_field("COEF_BUSY while waiting for the reference",
                   (value & env.regs.status_coef_busy) != 0, 1);
      expect_refused(line, env.regs.fcoef + 8 * 5, 77, "coefficient write while COEF_BUSY");
      expect_refused(line, env.regs.feq_train, 1, "FEQ_TRAIN while training");
      expect_refused(line, env.regs.feq_scale, 1, "FEQ_SCALE while training");
      expect_refused(line, env.regs.cmd, env.regs.cmd_epower_start, "error power while training");
      for (int tone = 0; tone < half; tone += 7) begin
        longint sum;
        read_pair(line, tone, 0, sum);
        read_pair(line, tone, 1, sum);
      end

      // Reference symbol with data symbols on both sides
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 1);
      env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
      wait_line_irq(line, env.regs.line_irq_train_done, "TRAIN_DONE");
      env.wait_dmp_symbols(line, 1);
      env.drain();
      gmb_tb_cover::hit($sformatf("feq_trained_log2n_%0d", line_log2n));
      env.line_rd(line, env.regs.feq_train_status, value);
      expect_field("SYMBOLS", (value >> env.regs.feq_train_status_symbols_shift) & 255, 4);
      env.line_rd(line, env.regs.status, value);
      expect_field("TRAIN_BUSY after TRAIN_DONE", (value & env.regs.status_train_busy) != 0, 0);
      read_coefficients(line, line_log2n);

      // Data mode on the trained coefficients
      env.mon.decision_check[line] = 1;
      env.mon.decision_training[line] = 1;
      env.mon.decision_seq_base[line] = 0;
      env.mon.line_decisions[line] = 0;
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 3);
      env.drain();
      env.mon.decision_check[line] = 0;
      if (env.mon.line_decisions[line] < 3 * (half - 2))
        gmb_tb_log::error(
            $sformatf("only %0d decisions of line %0d compared", env.mon.line_decisions[line], line
            ));
    endtask

    task body();
      int line = env.build.line_card ? 1 : 0;
      segment(line, 9, 1);
      segment(line, 10, 0);
      if (env.mon.decision_errors != 0)
        gmb_tb_log::error($sformatf(
                          "%0d of %0d decisions differ from the transmitted points",
                          env.mon.decision_errors,
                          env.mon.decisions
                          ));
    endtask
  endclass

  // LMS from perturbed coefficients, read back after freezing
  class gmb_test_feq_adapt extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 40 * 256;
    endfunction

    task body();
      int line = env.build.line_card ? 2 : 0;
      int taps[ModelTapsMax];
      int value;
      real early;
      real late;
      gmb_error_observer errors = new(line, 256);
      env.mon.observers.push_back(errors);

      // Channel coefficients, each turned by about 5 degrees and scaled by 1.08, at half the
      // mantissa so the product still fits 18 bits
      env.channel(line, 9, 64, 1, 40.0);
      env.setup_line(line, 9, 64, taps_loaded(), 8, 1);
      taps = taps_loaded();
      for (int tone = 0; tone < 256; tone++) begin
        int cr;
        int ci;
        int e;
        gmb_ch_feq_coef(line, tone, taps, 8, cr, ci, e);
        env.write_coef(line, tone, int'(0.538 * cr - 0.047 * ci), int'(0.538 * ci + 0.047 * cr),
                       e - 1);
      end
      env.line_wr(line, env.regs.feq_adapt, 0);
      bystanders(line);
      env.enable_line(line, env.regs.ctrl_adapt);
      env.wait_dmp_symbols(line, 4);

      // Table traffic while the FEQ writes the coefficients
      expect_refused(line, env.regs.fcoef + 8 * 9, 1, "coefficient word 0 while adapting");
      expect_refused(line, env.regs.fcoef + 8 * 9 + 4, 1, "coefficient word 1 while adapting");
      for (int read = 0; read < 40; read++) begin
        int tone = env.rng.range(0, 255);
        env.line_rd(line, env.regs.fcoef + 8 * tone, value);
        env.line_rd(line, env.regs.fcoef + 8 * tone + 4, value);
      end
      env.wait_dmp_symbols(line, 36);

      // Frozen at a quiet point, every coefficient read back
      env.drain();
      env.line_wr(line, env.regs.ctrl, env.regs.ctrl_enable);
      read_coefficients(line, 9);
      expect_accepted(line, env.regs.fcoef + 8 * 9, 1, "coefficient word 0 after freezing");
      expect_accepted(line, env.regs.fcoef + 8 * 9 + 4, 16 << env.regs.fcoef_exp_shift,
                      "coefficient word 1 after freezing");
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 3);

      if (errors.symbol_power.size() < 40)
        gmb_tb_log::error($sformatf("%0d symbols measured", errors.symbol_power.size()));
      else begin
        early = (errors.symbol_power[0] + errors.symbol_power[1]) / 2.0;
        late  = 0.0;
        for (int index = 36; index < 40; index++) late += errors.symbol_power[index] / 4.0;
        gmb_tb_log::note($sformatf(
                         "mean error power %0.1f over the first two symbols, %0.1f over symbols 36 to 39",
                         early,
                         late
                         ));
        if (!(late < early / 4.0))
          gmb_tb_log::error($sformatf(
                            "LMS did not converge: error power %0.1f, then %0.1f", early, late));
      end
      gmb_tb_cover::hit("lms_converged");
    endtask
  endclass

  // Error power window, 48-bit pairs read during accumulation and after it
  class gmb_test_epower extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 20 * 256;
    endfunction

    task body();
      int line = env.build.line_card ? 3 : 0;
      int taps[ModelTapsMax];
      int value;
      longint power;
      int wide = 0;
      env.channel(line, 9, 0, 0, 40.0);
      env.setup_line(line, 9, 0, taps_pass(), 16, 1);

      // Every third tone eight times too strong, so its error nears full scale
      taps = taps_pass();
      for (int tone = 0; tone < 256; tone += 3) begin
        int cr;
        int ci;
        int e;
        gmb_ch_feq_coef(line, tone, taps, 16, cr, ci, e);
        env.write_coef(line, tone, cr, ci, e - 3);
      end
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_epower_done);
      bystanders(line);
      env.enable_line(line);
      env.wait_dmp_symbols(line, 1);
      env.drain();

      expect_accepted(line, env.regs.feq_epower, 4, "FEQ_EPOWER of 16 symbols");
      expect_accepted(line, env.regs.cmd, env.regs.cmd_epower_start, "error power start");
      expect_refused(line, env.regs.feq_epower, 2, "FEQ_EPOWER while the window is open");
      expect_refused(line, env.regs.cmd, env.regs.cmd_epower_start, "second error power start");
      expect_refused(line, env.regs.cmd, env.regs.cmd_train_start,
                     "training start while the window is open");
      expect_refused(line, env.regs.facc, 0, "accumulator write");
      env.afe.start(line, 0);

      // Pairs read whole while the FEQ adds into them
      env.wait_dmp_symbols(line, 2);
      for (int read = 0; read < 150; read++) begin
        read_pair(line, env.rng.range(0, 255), 0, power);
        gmb_tb_cover::hit("epower_read_during_window");
      end
      wait_line_irq(line, env.regs.line_irq_epower_done, "EPOWER_DONE");
      env.drain();

      for (int tone = 0; tone < 256; tone++) begin
        read_pair(line, tone, 0, power);
        if (power >= 64'h1_0000_0000) wide++;
        read_pair(line, tone, 1, power);
      end
      if (wide == 0) gmb_tb_log::error("no error power above 32 bits, the high word went untested");
      gmb_tb_log::note($sformatf("%0d tones with error power above 2^32", wide));
      env.line_rd(line, env.regs.status, value);
      expect_field("EPOWER_BUSY after the window", (value & env.regs.status_epower_busy) != 0, 0);
      expect_accepted(line, env.regs.feq_epower, 1, "FEQ_EPOWER after the window");
    endtask
  endclass

  // Bank switch and offset with two old symbols held in the FFT engine, then
  // an average that must hold only symbols of the new epoch
  class gmb_test_train_epoch extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 1000;
    endfunction

    task body();
      int line = env.build.line_card ? 2 : 0;
      int symbol_cycles = 11 * (512 + 8) / env.build.samples_per_beat;
      int value;
      int mismatches = 0;
      longint sum_re;
      longint sum_im;
      gmb_fft_item last;

      training_line(line, 9, 8, 1, 300.0);
      env.write_teq(line, 1, taps_other(), 16);
      write_training(line, 2, 1);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_train_done);
      bystanders(line);
      env.enable_line(line);
      env.wait_fft_symbols(line, 2);

      // Old-epoch symbols wait in the FFT engine across the switch
      env.fft.latency_min = 3 * symbol_cycles;
      env.fft.latency_max = 3 * symbol_cycles;
      env.wait_fft_symbols(line, 2);
      expect_accepted(line, env.regs.cmd, env.regs.cmd_train_start, "training start");
      env.hold_line(line);
      env.line_wr(line, env.regs.offset, 5);
      env.line_wr(line, env.regs.cmd, env.regs.cmd_bank_switch);
      if (env.fft.waiting.size() < 2)
        gmb_tb_log::error(
            $sformatf("%0d symbols held in the FFT engine at the switch", env.fft.waiting.size()));
      else gmb_tb_cover::hit("old_epoch_symbols_held");
      env.afe.start(line, 0);
      env.wait_fft_symbols(line, 1);
      env.fft.latency_min = 20;
      env.fft.latency_max = 300;

      wait_status(line, env.regs.status_train_averaged, env.regs.status_train_averaged,
                  "TRAIN_AVERAGED");
      env.drain();
      env.line_rd(line, env.regs.status, value);
      expect_field("EPOCH after the switch", (value >> env.regs.status_epoch_shift) & 15, 1);
      env.line_rd(line, env.regs.feq_train_status, value);
      expect_field("SYMBOLS", (value >> env.regs.feq_train_status_symbols_shift) & 255, 4);

      // Without noise every new-epoch symbol is the same, so the sums are four times the last one
      last = env.fft.last_data[line];
      for (int tone = 0; tone < 256; tone++) begin
        read_pair(line, tone, 0, sum_re);
        read_pair(line, tone, 1, sum_im);
        if (sum_re != 4 * longint'(last.re[tone]) || sum_im != 4 * longint'(last.im[tone])) begin
          mismatches++;
          if (mismatches < 5)
            gmb_tb_log::error($sformatf(
                              "tone %0d sums (%0d, %0d), four new-epoch tones give (%0d, %0d)",
                              tone,
                              sum_re,
                              sum_im,
                              4 * longint'(last.re[tone]),
                              4 * longint'(last.im[tone])
                              ));
        end
      end

      env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
      wait_line_irq(line, env.regs.line_irq_train_done, "TRAIN_DONE");
      env.drain();
      read_coefficients(line, 9);
    endtask
  endclass

  // Correlator job on a periodic signal, then a saturating one
  class gmb_test_cor extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 1200;
    endfunction

    function int cfg0(int taps, int window, int delays);
      return taps | (window << env.regs.cor_cfg0_window_shift) |
          (delays << env.regs.cor_cfg0_delays_shift);
    endfunction

    function int cfg1(int delay0, int periods_log2, int shift);
      return delay0 | (periods_log2 << env.regs.cor_cfg1_periods_log2_shift) |
          (shift << env.regs.cor_cfg1_shift_shift);
    endfunction

    task read_correlations(int line);
      int value;
      for (int entry = 0; entry < env.regs.cor_entries; entry++) begin
        env.line_rd(line, env.regs.cor_table + 8 * entry, value);
        env.line_rd(line, env.regs.cor_table + 8 * entry + 4, value);
      end
    endtask

    task body();
      int line = env.build.line_card ? 1 : 0;
      int value;
      bit slverr;
      training_line(line, 9, 0, 2, 40.0);
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_cor_done);
      expect_line_reg(line, env.regs.cor_cfg0, env.regs.cor_cfg0_reset, "COR_CFG0 after reset");
      expect_refused(line, env.regs.cor_cfg0, cfg0(7, 20, 4), "COR_CFG0 with 7 taps");
      expect_refused(line, env.regs.cor_cfg0, cfg0(8, 0, 4), "COR_CFG0 with an empty window");
      expect_refused(line, env.regs.cor_cfg0, cfg0(8, 20, 33), "COR_CFG0 with 33 delays");
      expect_accepted(line, env.regs.cor_cfg0, cfg0(8, 20, 4), "COR_CFG0");
      expect_accepted(line, env.regs.cor_cfg1, cfg1(3, 1, 6), "COR_CFG1");
      env.apb.transfer(1, env.regs.line_addr(line, env.regs.cor_cmd), env.regs.cor_cmd_start,
                       4'b0001, value, slverr);
      if (!slverr) gmb_tb_log::error("COR_CMD with PSTRB 0001 accepted");
      bystanders(line);
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);

      // A running job holds the line's timing
      expect_accepted(line, env.regs.cor_cmd, env.regs.cor_cmd_start, "correlator start");
      env.line_rd(line, env.regs.cor_status, value);
      expect_field("COR_STATUS.BUSY after the start", value & env.regs.cor_status_busy,
                   env.regs.cor_status_busy);
      expect_refused(line, env.regs.cmd, env.regs.cmd_slip, "slip during a pass");
      expect_refused(line, env.regs.cmd, env.regs.cmd_stuff, "stuff during a pass");
      expect_refused(line, env.regs.offset, 3, "offset during a pass");
      expect_refused(line, env.regs.frame, 9, "frame during a pass");
      expect_refused(line, env.regs.cor_cfg0, cfg0(9, 20, 4), "COR_CFG0 while busy");
      expect_refused(line, env.regs.cor_cfg1, cfg1(3, 1, 6), "COR_CFG1 while busy");
      expect_refused(line, env.regs.cor_table, 5, "correlation word 0 while busy");
      expect_refused(line, env.regs.cor_table + 4, 5, "correlation word 1 while busy");
      gmb_tb_cover::hit("slip_refused_during_pass");
      for (int read = 0; read < 60; read++) begin
        int entry = env.rng.range(0, env.regs.cor_entries - 1);
        env.line_rd(line, env.regs.cor_table + 8 * entry, value);
        env.line_rd(line, env.regs.cor_table + 8 * entry + 4, value);
        env.cycles(200);
      end
      wait_bits(env.regs.line_addr(line, env.regs.cor_status), env.regs.cor_status_busy, 0,
                "end of the correlator job");
      env.drain();
      env.line_rd(line, env.regs.cor_status, value);
      expect_field("COR_STATUS after the job", value, env.regs.cor_status_done);
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field("COR_DONE", value & env.regs.line_irq_cor_done, env.regs.line_irq_cor_done);
      read_correlations(line);
      expect_accepted(line, env.regs.cmd, env.regs.cmd_slip, "slip after the job");
      gmb_tb_cover::hit("correlations_read_back");

      // Full-scale DC: ryy(0) passes 2^47 - 1 at the last sample of 2^17
      env.hold_line(line);
      gmb_trn_constant(line, 9, -32768);
      expect_accepted(line, env.regs.cor_cfg0, cfg0(8, 1, 1), "COR_CFG0 for saturation");
      expect_accepted(line, env.regs.cor_cfg1, cfg1(0, 8, 0), "COR_CFG1 for saturation");
      expect_accepted(line, env.regs.cor_cmd, env.regs.cor_cmd_start, "correlator start");
      env.afe.start(line, 0);
      wait_bits(env.regs.line_addr(line, env.regs.cor_status), env.regs.cor_status_saturated,
                env.regs.cor_status_saturated, "COR_STATUS.SATURATED", 2_500_000);
      env.wait_fft_symbols(line, 2);
      env.drain();
      expect_accepted(line, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset ends the job");
      env.line_rd(line, env.regs.cor_status, value);
      expect_field("COR_STATUS after the soft reset", value, env.regs.cor_status_saturated);
      for (int entry = 0; entry < 8; entry++) begin
        env.line_rd(line, env.regs.cor_table + 8 * entry, value);
        env.line_rd(line, env.regs.cor_table + 8 * entry + 4, value);
        expect_field($sformatf("ryy(%0d) high word", entry), value, 32'h7fff);
      end
      gmb_tb_cover::hit("correlator_saturated");
    endtask
  endclass

  // Registers of training, error power and the correlator
  class gmb_test_regs_train extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 100;
    endfunction

    task body();
      int lines = env.build.num_lines;
      int value;
      bit slverr;
      int rw[6] = '{
          env.regs.feq_adapt,
          env.regs.feq_epower,
          env.regs.feq_train,
          env.regs.feq_scale,
          env.regs.cor_cfg0,
          env.regs.cor_cfg1
      };
      int read_only[2] = '{env.regs.feq_train_status, env.regs.cor_status};

      // Reset values and field masks
      for (int line = 0; line < lines; line++) begin
        foreach (rw[index]) env.line_rd(line, rw[index], value);
        foreach (read_only[index]) env.line_rd(line, read_only[index], value);
        env.line_rd(line, env.regs.cor_cmd, value);
        foreach (rw[index]) begin
          if (rw[index] == env.regs.cor_cfg0) continue;
          expect_accepted(line, rw[index], -1, "all ones");
          env.line_rd(line, rw[index], value);
          env.apb.transfer(1, env.regs.line_addr(line, rw[index]), env.rng.word(), 4'b0010, value,
                           slverr);
          env.line_rd(line, rw[index], value);
        end
        foreach (read_only[index]) expect_refused(line, read_only[index], 0, "read-only register");
        expect_accepted(line, env.regs.line_irq_enable, -1, "IRQ_ENABLE");
        env.line_rd(line, env.regs.line_irq_enable, value);
        expect_field("IRQ_ENABLE with every bit written", value, env.regs.line_irq_all);
        expect_accepted(line, env.regs.line_irq_enable, 0, "IRQ_ENABLE");
      end

      // Solver and sequencer registers
      for (int line = 0; line < lines; line++) begin
        int job_rw[5] = '{
            gmb_hdr("SLV_CFG0"),
            gmb_hdr("SLV_CFG1"),
            gmb_hdr("SLV_EXP0"),
            gmb_hdr("SLV_EXP1"),
            gmb_hdr("TSEQ_CFG")
        };
        int job_read_only[7] = '{
            gmb_hdr("SLV_STATUS"),
            gmb_hdr("SLV_DELAY"),
            gmb_hdr("SLV_MSE"),
            gmb_hdr("SLV_FAILED"),
            gmb_hdr("SLV_RESIDUAL"),
            gmb_hdr("SLV_SCALE"),
            gmb_hdr("TSEQ_STATUS")
        };
        int cfg0 = gmb_hdr("SLV_CFG0");
        int cfg1 = gmb_hdr("SLV_CFG1");

        foreach (job_rw[index]) env.line_rd(line, job_rw[index], value);
        foreach (job_read_only[index]) env.line_rd(line, job_read_only[index], value);
        env.line_rd(line, gmb_hdr("SLV_CMD"), value);
        env.line_rd(line, gmb_hdr("TSEQ_CMD"), value);

        expect_refused(line, cfg0, -1, "SLV_CFG0 with TAPS of 63");
        expect_refused(line, cfg0, 7 | (16 << 8) | (4 << 16), "SLV_CFG0 with TAPS of 7");
        expect_refused(line, cfg0, 8 | (0 << 8) | (4 << 16), "SLV_CFG0 with WINDOW of 0");
        expect_refused(line, cfg0, 8 | (129 << 8) | (4 << 16), "SLV_CFG0 with WINDOW of 129");
        expect_refused(line, cfg0, 8 | (16 << 8) | (33 << 16), "SLV_CFG0 with DELAYS of 33");
        expect_accepted(line, cfg0, 32'hffe0_80e0, "SLV_CFG0 at its limits, reserved bits set");
        env.line_rd(line, cfg0, value);
        expect_field("SLV_CFG0 fields", value, 32'h0020_8020);
        expect_accepted(line, cfg1, -1, "SLV_CFG1 all ones");
        env.line_rd(line, cfg1, value);
        expect_refused(line, cfg1, 5, "SLV_CFG1 with ITERATIONS of 0");
        env.apb.transfer(1, env.regs.line_addr(line, cfg1), 0, 4'b0100, value, slverr);
        if (!slverr) gmb_tb_log::error("SLV_CFG1 byte write of ITERATIONS 0 accepted");
        env.apb.transfer(1, env.regs.line_addr(line, cfg1), 32'h0000_0012, 4'b0001, value, slverr);
        env.line_rd(line, cfg1, value);

        foreach (job_rw[index]) begin
          if (job_rw[index] == cfg0 || job_rw[index] == cfg1) continue;
          expect_accepted(line, job_rw[index], -1, "all ones");
          env.line_rd(line, job_rw[index], value);
          env.apb.transfer(1, env.regs.line_addr(line, job_rw[index]), env.rng.word(), 4'b0010,
                           value, slverr);
          env.line_rd(line, job_rw[index], value);
        end
        foreach (job_read_only[index])
        expect_refused(line, job_read_only[index], 0, "read-only register");
        expect_accepted(line, cfg0, 32'h0001_0108, "SLV_CFG0 back to reset");
      end

      // Tables: accumulators are read-only, correlations end at entry 349
      expect_refused(0, env.regs.facc, 0, "accumulator write");
      expect_refused(0, env.regs.facc + 8 * env.build.n_max(), 0,
                     "accumulator word past the table");
      env.apb.read(env.regs.line_addr(0, env.regs.facc + 8 * env.build.n_max()), value, slverr);
      if (!slverr) gmb_tb_log::error("read past the accumulator table accepted");
      env.apb.read(env.regs.line_addr(0, env.regs.cor_table + 8 * env.regs.cor_entries), value,
                   slverr);
      if (!slverr) gmb_tb_log::error("read of correlation entry 350 accepted");
      expect_accepted(0, env.regs.cor_table + 8 * 3, 32'h8765_4321, "correlation word 0");
      expect_accepted(0, env.regs.cor_table + 8 * 3 + 4, 32'hffff_8001, "correlation word 1");
      env.line_rd(0, env.regs.cor_table + 8 * 3, value);
      expect_field("correlation word 0", value, 32'h8765_4321);
      env.line_rd(0, env.regs.cor_table + 8 * 3 + 4, value);
      expect_field("correlation word 1 sign-extended from bit 47", value, 32'hffff_8001);

      // Commands that meet
      expect_refused(0, env.regs.cmd, env.regs.cmd_train_start | env.regs.cmd_epower_start,
                     "training and error power in one write");
      expect_accepted(0, env.regs.cmd, env.regs.cmd_train_start, "training start");
      expect_refused(0, env.regs.cmd, env.regs.cmd_train_start, "second training start");
      expect_refused(0, env.regs.cmd, env.regs.cmd_epower_start, "error power while training");
      expect_refused(0, env.regs.feq_train, 3, "FEQ_TRAIN while training");
      expect_refused(0, env.regs.feq_scale, 3, "FEQ_SCALE while training");
      expect_accepted(0, env.regs.feq_epower, 3, "FEQ_EPOWER while training");
      env.cycles(20);
      env.line_rd(0, env.regs.status, value);
      expect_field("TRAIN_BUSY", (value & env.regs.status_train_busy) != 0, 1);

      // Soft reset ends training without an event
      expect_accepted(0, env.regs.cmd, env.regs.cmd_soft_reset | env.regs.cmd_epower_start,
                      "soft reset");
      env.cycles(20);
      env.line_rd(0, env.regs.status, value);
      expect_field("TRAIN_BUSY after soft reset", (value & env.regs.status_train_busy) != 0, 0);
      expect_field("EPOWER_BUSY after soft reset with EPOWER_START",
                   (value & env.regs.status_epower_busy) != 0, 0);
      env.line_rd(0, env.regs.line_irq_status, value);
      expect_field("TRAIN_DONE after soft reset", value & env.regs.line_irq_train_done, 0);
      expect_accepted(0, env.regs.cmd, env.regs.cmd_epower_start, "error power start");
      expect_refused(0, env.regs.cmd, env.regs.cmd_train_start, "training while error power");
      expect_refused(0, env.regs.feq_epower, 2, "FEQ_EPOWER while error power");
      expect_accepted(0, env.regs.feq_train, 2, "FEQ_TRAIN while error power");
      expect_accepted(0, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset");

      // Correlator start without samples stays busy and holds the timing
      expect_accepted(0, env.regs.cor_cmd, env.regs.cor_cmd_start, "correlator start");
      env.cycles(4);
      env.line_rd(0, env.regs.cor_status, value);
      expect_field("COR_STATUS", value, env.regs.cor_status_busy);
      expect_refused(0, env.regs.cmd, env.regs.cmd_slip, "slip while the correlator runs");
      expect_refused(0, env.regs.cor_cfg1, 1, "COR_CFG1 while the correlator runs");
      expect_accepted(0, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset ends the job");
      env.cycles(4);
      env.line_rd(0, env.regs.cor_status, value);
      expect_field("COR_STATUS after soft reset", value, 0);
      expect_accepted(0, env.regs.cmd, env.regs.cmd_slip, "slip after the job");
    endtask
  endclass

  function automatic gmb_tb_test make_train_test(string name, gmb_tb_env env);
    gmb_test_feq_train feq_train;
    gmb_test_feq_adapt feq_adapt;
    gmb_test_epower epower;
    gmb_test_train_epoch train_epoch;
    gmb_test_cor cor;
    gmb_test_regs_train regs_train;
    case (name)
      "feq_train": begin
        feq_train = new(env);
        return feq_train;
      end
      "feq_adapt": begin
        feq_adapt = new(env);
        return feq_adapt;
      end
      "epower": begin
        epower = new(env);
        return epower;
      end
      "train_epoch": begin
        train_epoch = new(env);
        return train_epoch;
      end
      "cor": begin
        cor = new(env);
        return cor;
      end
      "regs_train": begin
        regs_train = new(env);
        return regs_train;
      end
      default: return null;
    endcase
  endfunction

endpackage
