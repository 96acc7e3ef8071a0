// Implementation noise with coefficients the FEQ trained itself, held and then adapting

package gmb_tb_noise_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;

  import "DPI-C" function int gmb_noise_beats(input int log2n);

  localparam real NoiseTargetDb = 60.0;
  localparam int NoiseCe = 16;
  localparam real NoiseSnrDb = 60.0;
  localparam int NoiseAverageLog2 = 2;
  localparam int SymbolsPerMode = 3;
  localparam int CoefSamples = 64;

  // STEP 0 is the largest LMS step. It moves the 18-bit view of a trained coefficient by
  // about one LSB per symbol at this SNR, so the coefficient changes under the measurement.
  localparam int NoiseAdaptStep = 0;

  class gmb_test_noise_trained extends gmb_train_test;
    int coef_word0[$];
    int coef_word1[$];

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 0;
      for (int l2 = 9; l2 <= env.build.log2n_max; l2++)
        min_checks += 2 * SymbolsPerMode * ((1 << (l2 - 1)) - 2);
    endfunction

    // Periodic source through a loop and the loaded TEQ, so the TEQ output fills its 24 bits
    task noise_line(int line, int line_log2n, int loop_id);
      env.channel(line, line_log2n, NoiseCe, 0, 40.0);
      gmb_trn_config(line, line_log2n, NoiseCe, loop_id, NoiseSnrDb,
                     env.seed * 13 + 64 * line + line_log2n);
      env.afe.training_source[line] = 1;
      env.setup_line(line, line_log2n, NoiseCe, taps_loaded(), 8, 0);
      for (int word = 0; word < (1 << (line_log2n - 1)); word++)
        env.line_wr(line, env.regs.ref_window + 4 * word, gmb_trn_ref_word(line, word));
    endtask

    function int loaded_tones(int line, int line_log2n);
      int count = 0;
      for (int tone = 0; tone < (1 << (line_log2n - 1)); tone++) begin
        if (env.bits[line][env.active_load[line]][tone] != 0) count++;
      end
      return count;
    endfunction

    // Evenly spread tones, each read checked by the model against its own copy
    task sample_coefficients(int line, int line_log2n);
      int half = 1 << (line_log2n - 1);
      int stride = half / CoefSamples;
      int value;
      coef_word0.delete();
      coef_word1.delete();
      for (int tone = 1; tone < half; tone += stride) begin
        env.line_rd(line, env.regs.fcoef + 8 * tone, value);
        coef_word0.push_back(value);
        env.line_rd(line, env.regs.fcoef + 8 * tone + 4, value);
        coef_word1.push_back(value);
      end
    endtask

    // Data symbols in one mode, from a quiescent point to the next
    task measure(int line, int line_log2n, string mode);
      int  symbols_before = env.mon.dmp_symbols[line];
      int  symbols;
      int  expected_beats;
      int  beats;
      real worst;

      gmb_noise_reset();
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, SymbolsPerMode);
      env.drain();

      symbols = env.mon.dmp_symbols[line] - symbols_before;
      expected_beats = symbols * loaded_tones(line, line_log2n);
      beats = gmb_noise_beats(line_log2n);
      worst = gmb_noise_worst_db(line_log2n);
      $display("GMB-NOISE-TRAINED log2n=%0d mode=%s worst_db=%0.2f", line_log2n, mode, worst);
      gmb_tb_log::note(
          $sformatf(
          "log2n=%0d %s: %0d symbols, %0d tone beats measured", line_log2n, mode, symbols, beats));
      if (beats == 0 || beats != expected_beats)
        gmb_tb_log::error($sformatf(
                          "log2n %0d %s: %0d tone beats measured, %0d symbols give %0d",
                          line_log2n,
                          mode,
                          beats,
                          symbols,
                          expected_beats
                          ));
      else if (worst < NoiseTargetDb)
        gmb_tb_log::error(
            $sformatf(
            "log2n %0d %s: implementation noise only %0.2f dB below signal", line_log2n, mode, worst
            ));
    endtask

    task segment(int line, int line_log2n, bit first);
      int  half = 1 << (line_log2n - 1);
      int  worst_tone;
      int  value;
      int  changed = 0;
      real margin;
      if (!first) env.global_reset(4);
      // Flat loop and six-tap notch loop in turn. The four-tap loop is left out because its
      // null at N/2 leaves the top tones too little margin for exact decisions.
      noise_line(line, line_log2n, (line_log2n % 2 == 1) ? 2 : 0);
      write_training(line, NoiseAverageLog2, 0);

      margin = gmb_trn_decision_margin(line, NoiseAverageLog2, worst_tone);
      if (margin < DecisionMargin)
        gmb_tb_log::error($sformatf(
                          "log2n %0d: tone %0d keeps only %0.1f standard deviations, %0.1f are needed",
                          line_log2n,
                          worst_tone,
                          margin,
                          DecisionMargin
                          ));

      // Average of the periodic symbol, then the reference symbol behind data
      env.line_wr(line, env.regs.line_irq_enable, env.regs.line_irq_train_done);
      expect_accepted(line, env.regs.cmd, env.regs.cmd_train_start, "training start");
      env.enable_line(line);
      wait_status(line, env.regs.status_train_averaged, env.regs.status_train_averaged,
                  "TRAIN_AVERAGED");
      gmb_trn_data(line, 1);
      env.command(line, env.regs.cmd_ref_send, 0, "reference symbol");
      wait_line_irq(line, env.regs.line_irq_train_done, "TRAIN_DONE");
      env.drain();
      env.line_rd(line, env.regs.feq_train_status, value);
      expect_field($sformatf("log2n %0d SYMBOLS", line_log2n),
                   (value >> env.regs.feq_train_status_symbols_shift) & 255, 1 << NoiseAverageLog2);
      sample_coefficients(line, line_log2n);

      env.mon.decision_check[line] = 1;
      env.mon.decision_training[line] = 1;
      env.mon.decision_seq_base[line] = 0;
      env.mon.line_decisions[line] = 0;
      measure(line, line_log2n, "trained");

      // ADAPT and STEP written at a quiescent point, so every later symbol adapts
      env.line_wr(line, env.regs.feq_adapt, NoiseAdaptStep);
      env.line_wr(line, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_adapt);
      begin
        int trained_word0[$] = coef_word0;
        int trained_word1[$] = coef_word1;
        measure(line, line_log2n, "adapting");
        sample_coefficients(line, line_log2n);
        foreach (coef_word0[index]) begin
          if (coef_word0[index] != trained_word0[index] || coef_word1[index] != trained_word1[index])
            changed++;
        end
      end
      gmb_tb_log::note($sformatf(
                       "log2n=%0d: %0d of %0d sampled coefficients moved while adapting",
                       line_log2n,
                       changed,
                       coef_word0.size()
                       ));
      if (2 * changed < coef_word0.size())
        gmb_tb_log::error($sformatf(
                          "log2n %0d: only %0d of %0d sampled coefficients moved while adapting",
                          line_log2n,
                          changed,
                          coef_word0.size()
                          ));

      env.mon.decision_check[line] = 0;
      if (env.mon.line_decisions[line] < 2 * SymbolsPerMode * (half - 2))
        gmb_tb_log::error($sformatf(
                          "log2n %0d: only %0d decisions of line %0d compared",
                          line_log2n,
                          env.mon.line_decisions[line],
                          line
                          ));
    endtask

    // One line per size, turning through the line card's lines
    task body();
      for (int l2 = 9; l2 <= env.build.log2n_max; l2++)
        segment((l2 - 9) % env.build.num_lines, l2, l2 == 9);
      if (env.mon.decision_errors != 0)
        gmb_tb_log::error($sformatf(
                          "%0d of %0d decisions differ from the transmitted points",
                          env.mon.decision_errors,
                          env.mon.decisions
                          ));
    endtask
  endclass

  function automatic gmb_tb_test make_noise_test(string name, gmb_tb_env env);
    gmb_test_noise_trained noise_trained;
    if (name == "noise_trained") begin
      noise_trained = new(env);
      return noise_trained;
    end
    return null;
  endfunction

endpackage
