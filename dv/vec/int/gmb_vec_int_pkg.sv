// Line card with the upstream canceller: crosstalk, error power, descriptor watch and tests

package gmb_vec_int_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_vec_tb_util_pkg::*;
  import gmb_vec_tb_agents_pkg::*;
  import gmb_vec_tb_model_pkg::*;
  import gmb_vec_tb_env_pkg::*;

  localparam int Lines = 4;
  localparam int TonesMax = 4096;
  localparam int SeqMask = 32'hffff;
  localparam int RefBit = 20;

  // The equalizer's FEQ keeps eight descriptors
  localparam int DescriptorSlots = 8;

  // Mean energy of the 16-point grid at 4 bits per tone, and the FEQ's 10 fraction bits
  localparam real GridEnergy = 10.0;
  localparam real GridScale = 1024.0;

  // Double-precision zero forcing of the binder, which the vectoring testbench does not import
  import "DPI-C" function void gmb_vec_ch_solution(
    input  int  dir,
    input  int  kind,
    input  int  mask,
    input  int  tone,
    input  int  row_line,
    input  int  column_line,
    output real re,
    output real im
  );

  // Far-end crosstalk added to the FFT engine's returned tones. Line i's tone k of seq s gets
  // F_ij(k) G_j(k) X_j(s, k) from every other coupled line j, with F_ij = H_ij / H_jj of the
  // vectoring binder and G_j the equalizer channel's gain, so the tone carries the other line's
  // received tone of the same symbol time scaled by the binder's coupling.
  class gmb_vec_int_fext;
    real    coupling_re    [Lines] [   Lines] [TonesMax];
    real    coupling_im    [Lines] [   Lines] [TonesMax];
    real    gain_re        [Lines] [TonesMax];
    real    gain_im        [Lines] [TonesMax];
    bit     coupled        [Lines];
    int     tones          [Lines];
    longint beats_changed;
    longint points_missing;

    function new();
      beats_changed  = 0;
      points_missing = 0;
      for (int line = 0; line < Lines; line++) begin
        coupled[line] = 0;
        tones[line]   = 0;
      end
    endfunction

    // Binder couplings and the line's channel gain through its TEQ
    function void build(int seed, real fext_db, int line_log2n, int taps[ModelTapsMax],
                        int teq_shift);
      int half = 1 << (line_log2n - 1);
      gmb_vec_ch_config(line_log2n, seed, -200.0, fext_db);
      for (int line = 0; line < Lines; line++) begin
        tones[line] = half;
        for (int tone = 0; tone < half; tone++) begin
          int  cr;
          int  ci;
          int  e;
          real coef_re;
          real coef_im;
          real magnitude;
          gmb_ch_feq_coef(line, tone, taps, teq_shift, cr, ci, e);
          coef_re = real'(cr) / (2.0 ** e);
          coef_im = real'(ci) / (2.0 ** e);
          magnitude = coef_re * coef_re + coef_im * coef_im;
          gain_re[line][tone] = (magnitude > 0.0) ? GridScale * coef_re / magnitude : 0.0;
          gain_im[line][tone] = (magnitude > 0.0) ? -GridScale * coef_im / magnitude : 0.0;
        end
      end
      for (int row = 0; row < Lines; row++)
      for (int column = 0; column < Lines; column++)
      for (int tone = 0; tone < half; tone++) begin
        real cross_re;
        real cross_im;
        real direct_re;
        real direct_im;
        real power;
        coupling_re[row][column][tone] = 0.0;
        coupling_im[row][column][tone] = 0.0;
        if (row == column) continue;
        gmb_vec_ch_gain(DirUs, tone, row, column, cross_re, cross_im);
        gmb_vec_ch_gain(DirUs, tone, column, column, direct_re, direct_im);
        power = direct_re * direct_re + direct_im * direct_im;
        coupling_re[row][column][tone] = (cross_re * direct_re + cross_im * direct_im) / power;
        coupling_im[row][column][tone] = (cross_im * direct_re - cross_re * direct_im) / power;
      end
    endfunction

    static function int clamp32(real value);
      real rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
      if (rounded > 2147483647.0) return 32'h7fffffff;
      if (rounded < -2147483648.0) return 32'h80000000;
      return int'(longint'(rounded));
    endfunction

    // One returned tone with the crosstalk of the other coupled lines added
    function logic [63:0] apply(int line, int tuser, int tone, logic [63:0] data);
      real sum_re;
      real sum_im;
      int  seq = tuser & SeqMask;
      if (!coupled[line] || ((tuser >> RefBit) & 1) || tone >= tones[line]) return data;
      sum_re = real'(int'(data[31:0]));
      sum_im = real'(int'(data[63:32]));
      for (int other = 0; other < Lines; other++) begin
        int  x_re;
        int  x_im;
        int  bits;
        real wave_re;
        real wave_im;
        real f_re;
        real f_im;
        if (other == line || !coupled[other]) continue;
        bits = gmb_ch_tx_point(other, seq, tone, x_re, x_im);
        if (bits < 0) begin
          points_missing++;
          continue;
        end
        if (bits == 0) continue;
        wave_re = gain_re[other][tone] * x_re - gain_im[other][tone] * x_im;
        wave_im = gain_re[other][tone] * x_im + gain_im[other][tone] * x_re;
        f_re = coupling_re[line][other][tone];
        f_im = coupling_im[line][other][tone];
        sum_re += f_re * wave_re - f_im * wave_im;
        sum_im += f_re * wave_im + f_im * wave_re;
      end
      beats_changed++;
      return {clamp32(sum_im), clamp32(sum_re)};
    endfunction
  endclass

  // Demapper error power per line over a window of sequence numbers
  class gmb_vec_int_power extends gmb_dmp_observer;
    int     first_seq[Lines];
    int     last_seq [Lines];
    real    sum      [Lines];
    longint count    [Lines];
    longint saturated[Lines];

    function new();
      for (int line = 0; line < Lines; line++) window(line, 1, 0);
    endfunction

    function void window(int line, int first, int last);
      first_seq[line] = first;
      last_seq[line]  = last;
      sum[line]       = 0.0;
      count[line]     = 0;
      saturated[line] = 0;
    endfunction

    virtual function void beat(int line, int seq, int tuser, int zr, int zi, int er, int ei);
      int bits = tuser & 15;
      bit flag = (tuser >> 4) & 1;
      if (seq < first_seq[line] || seq > last_seq[line] || bits == 0 || flag) return;
      if (er == 32767 || er == -32768 || ei == 32767 || ei == -32768) saturated[line]++;
      sum[line] += real'(er) * real'(er) + real'(ei) * real'(ei);
      count[line]++;
    endfunction

    // Error power against the grid's signal power, in dB
    function real relative_db(int line);
      if (count[line] == 0) return 0.0;
      return 10.0 * $log10(sum[line] / count[line] / (GridScale * GridScale * GridEnergy));
    endfunction
  endclass

  // Descriptors in flight: symbols started on m_fft whose first tone has not reached the FEQ
  class gmb_vec_int_descriptors;
    gmb_vif_t    vif;
    gmb_tb_state state;
    int          outstanding;
    int          peak;
    int          peak_steady;
    bit          steady;
    bit          fft_in_symbol;
    bit          ret_in_symbol;

    function new(gmb_vif_t vif, gmb_tb_state state);
      this.vif      = vif;
      this.state    = state;
      outstanding   = 0;
      peak          = 0;
      peak_steady   = 0;
      steady        = 0;
      fft_in_symbol = 0;
      ret_in_symbol = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (state.in_reset) begin
          outstanding   = 0;
          fft_in_symbol = 0;
          ret_in_symbol = 0;
          continue;
        end
        if (vif.m_fft_tvalid === 1'b1 && vif.m_fft_tready === 1'b1) begin
          if (!fft_in_symbol) outstanding++;
          fft_in_symbol = vif.m_fft_tlast !== 1'b1;
        end
        if (vif.s_fft_tvalid === 1'b1 && vif.s_fft_tready === 1'b1) begin
          if (!ret_in_symbol) outstanding--;
          ret_in_symbol = vif.s_fft_tlast !== 1'b1;
        end
        if (outstanding > peak) peak = outstanding;
        if (steady && outstanding > peak_steady) peak_steady = outstanding;
      end
    endtask
  endclass

  // Both blocks, the crosstalk and the shared checks
  virtual class gmb_vec_int_test extends gmb_tb_test;
    gmb_vec_env             vec;
    gmb_vec_int_fext        fext;
    gmb_vec_int_power       power;
    gmb_vec_int_descriptors descriptors;
    int                     log2n;
    int                     ce;
    real                    snr_db;
    real                    fext_db;
    int                     coef_word   [Lines][Lines][TonesMax];

    function new(gmb_tb_env env, gmb_vec_env vec, gmb_vec_int_fext fext,
                 gmb_vec_int_descriptors descriptors);
      super.new(env);
      this.vec = vec;
      this.fext = fext;
      this.descriptors = descriptors;
      power = new();
      env.mon.observers.push_back(power);
      log2n   = 13;
      ce      = 0;
      snr_db  = 45.0;
      fext_db = -30.0;
    endfunction

    function int tones();
      return 1 << (log2n - 1);
    endfunction

    // Equalizer lines on flat loops, so every line sees the same channel gain
    task setup_lines(int mask);
      for (int line = 0; line < Lines; line++) begin
        if (!((mask >> line) & 1)) continue;
        env.channel(line, log2n, ce, 0, snr_db);
        env.setup_line(line, log2n, ce, taps_pass(), 16, 1);
      end
      fext.build(env.seed, fext_db, log2n, taps_pass(), 16);
    endtask

    // First-order zero forcing of the binder, as Q2.14 words
    function void zero_forcing(int mask);
      for (int row = 0; row < Lines; row++)
      for (int column = 0; column < Lines; column++)
      for (int tone = 0; tone < tones(); tone++) begin
        real re;
        real im;
        int  word_re;
        int  word_im;
        coef_word[row][column][tone] = 0;
        if (row == column || !((mask >> row) & 1) || !((mask >> column) & 1)) continue;
        gmb_vec_ch_solution(DirUs, 3, mask, tone, row, column, re, im);
        word_re = gmb_vec_int_fext::clamp32(re * 16384.0);
        word_im = gmb_vec_int_fext::clamp32(im * 16384.0);
        if (word_re > 32767) word_re = 32767;
        if (word_re < -32768) word_re = -32768;
        if (word_im > 32767) word_im = 32767;
        if (word_im < -32768) word_im = -32768;
        coef_word[row][column][tone] = ((word_im & 'hffff) << 16) | (word_re & 'hffff);
      end
    endfunction

    // Upstream direction: one N, whole band, no sync sets, a time-out of two symbols
    task setup_canceller();
      int offsets[4] = '{0, 0, 0, 0};
      int symbol_cycles = 11 * ((1 << log2n) + ce);
      vec.write_dir(DirUs, RegVecMask, 0);
      vec.write_dir(DirUs, RegSyncPeriod, 0);
      vec.sync[DirUs].period = 0;
      vec.configure(DirUs, 0, 0, log2n, 0, tones() - 1);
      vec.offsets(DirUs, offsets);
      vec.write_dir(DirUs, RegSetTimeout, 2 * symbol_cycles);
      vec.clear_all(DirUs);
      vec.wait_clear(DirUs);
    endtask

    task load_coefficients(int mask);
      bit gaps = vec.apb.no_gaps;
      vec.apb.no_gaps = 1;
      for (int tone = 0; tone < tones(); tone++)
        for (int row = 0; row < Lines; row++)
          for (int column = 0; column < Lines; column++)
            if (row != column && ((mask >> row) & 1) && ((mask >> column) & 1))
              vec.write_coef(DirUs, tone, row, column, coef_word[row][column][tone]);
      vec.apb.no_gaps = gaps;
    endtask

    // Error power over count symbols of the lines of mask, starting after every open set
    task measure(int mask, int count, output real db[Lines]);
      int first = 0;
      for (int line = 0; line < Lines; line++)
        if (((mask >> line) & 1) && env.mon.fft_symbols[line] > first)
          first = env.mon.fft_symbols[line];
      for (int line = 0; line < Lines; line++)
        if ((mask >> line) & 1) power.window(line, first + 2, first + 1 + count);
      for (int line = 0; line < Lines; line++)
        if ((mask >> line) & 1) begin
          while (env.mon.dmp_symbols[line] < first + 2 + count + 1) @(negedge env.vif.clk);
        end
      for (int line = 0; line < Lines; line++) begin
        db[line] = power.relative_db(line);
        if (((mask >> line) & 1) && power.count[line] < longint'(count) * (tones() - 2) / 2)
          gmb_tb_log::error($sformatf(
                            "line %0d: only %0d error samples in the window of %0d symbols",
                            line,
                            power.count[line],
                            count
                            ));
        if (((mask >> line) & 1) && power.saturated[line] != 0)
          gmb_tb_log::error($sformatf(
                            "line %0d: %0d slicer errors clamped", line, power.saturated[line]));
      end
    endtask

    // Error power of line i the tables predict, noise and crosstalk against the grid's signal.
    // The cancelled case takes the binder's solution itself, not the words we loaded, so a wrong
    // word or address in the load shows as a gain off the prediction.
    function real predicted_db(int line, int mask, bit cancelled);
      real total = 0.0;
      int  count = 0;
      for (int tone = 1; tone <= tones() - 2; tone++) begin
        real residual = 0.0;
        real direct = fext.gain_re[line][tone] ** 2 + fext.gain_im[line][tone] ** 2;
        for (int source = 0; source < Lines; source++) begin
          real sum_re = (source == line) ? 0.0 : fext.coupling_re[line][source][tone];
          real sum_im = (source == line) ? 0.0 : fext.coupling_im[line][source][tone];
          real scale;
          if (!((mask >> source) & 1)) continue;
          if (cancelled) begin
            for (int middle = 0; middle < Lines; middle++) begin
              real c_re;
              real c_im;
              real f_re;
              real f_im;
              if (middle == line || !((mask >> middle) & 1)) continue;
              gmb_vec_ch_solution(DirUs, 3, mask, tone, line, middle, c_re, c_im);
              f_re = (middle == source) ? 1.0 : fext.coupling_re[middle][source][tone];
              f_im = (middle == source) ? 0.0 : fext.coupling_im[middle][source][tone];
              sum_re += c_re * f_re - c_im * f_im;
              sum_im += c_re * f_im + c_im * f_re;
            end
          end
          scale = (fext.gain_re[source][tone] ** 2 + fext.gain_im[source][tone] ** 2) / direct;
          residual += (sum_re * sum_re + sum_im * sum_im) * scale;
        end
        total += residual;
        count++;
      end
      return 10.0 * $log10(total / count + 10.0 ** (-snr_db / 10.0));
    endfunction

    // Every data symbol delivered, nothing skipped, dropped or stalled for a slot
    task check_delivery(int lines_mask, int drop_mask, string when);
      int value;
      for (int line = 0; line < Lines; line++) begin
        if (!((lines_mask >> line) & 1)) continue;
        env.line_rd(line, env.regs.drop_count, value);
        if (((drop_mask >> line) & 1) && value != 0)
          gmb_tb_log::error($sformatf("line %0d dropped %0d symbol(s) %s", line, value, when));
        if (env.mon.dmp_symbols[line] != env.mon.fft_symbols[line])
          gmb_tb_log::error($sformatf(
                            "line %0d: %0d data symbols sent, %0d reached the demapper",
                            line,
                            env.mon.fft_symbols[line],
                            env.mon.dmp_symbols[line]
                            ));
      end
      env.global_rd(env.regs.desc_skipped_count, value);
      if (value != 0) gmb_tb_log::error($sformatf("%0d descriptor(s) skipped %s", value, when));
      env.global_rd(env.regs.rec_missing_count, value);
      if (value != 0) gmb_tb_log::error($sformatf("%0d timing record(s) missing %s", value, when));
      env.global_rd(env.regs.sym_unmatched_count, value);
      if (value != 0)
        gmb_tb_log::error($sformatf("%0d returned symbol(s) unmatched %s", value, when));
      if (descriptors.peak_steady >= DescriptorSlots)
        gmb_tb_log::error($sformatf(
                          "%0d descriptors in flight in steady state, the framer had no slot to start a symbol",
                          descriptors.peak_steady
                          ));
      $display("GMB-VEC-FIGURE descriptors_in_flight_peak %0d of %0d", descriptors.peak_steady,
               DescriptorSlots);
      if (fext.points_missing != 0)
        gmb_tb_log::error(
            $sformatf("%0d crosstalk points were not yet sent by their line", fext.points_missing));
    endtask

    // Canceller counters of the lines of mask, each judged by the vectoring model too
    task check_canceller(int mask, string when);
      int value;
      for (int line = 0; line < Lines; line++) begin
        if (!((mask >> line) & 1)) continue;
        for (int index = 0; index < 4; index++) begin
          int offsets[4] = '{RegMissing, RegLate, RegSize, RegSat};
          string names[4] = '{"MISSING", "LATE", "SIZE", "SAT"};
          vec.read_dir(DirUs, offsets[index] + 4 * line, value);
          if (value != 0)
            gmb_tb_log::error(
                $sformatf("canceller %s of line %0d is %0d %s", names[index], line, value, when));
        end
      end
    endtask

    // Vectoring model's verdicts folded into the line card's result
    function void fold_vectoring();
      vec.ref_model.final_check();
      $display("GMB-TB upstream: %0d symbols and %0d tones compared with the vectoring model",
               vec.sb.symbols_compared[DirUs], vec.sb.tones_compared[DirUs]);
      if (gmb_vec_log::errors != 0)
        gmb_tb_log::error($sformatf(
                          "vectoring model: %0d error(s), first: %s",
                          gmb_vec_log::errors,
                          gmb_vec_log::first_error
                          ));
      if (vec.sb.symbols_compared[DirUs] == 0)
        gmb_tb_log::error("no canceller output was compared with the vectoring model");
    endfunction
  endclass

  // Four lines at N = 8,192 with crosstalk, error power without and with the loaded canceller
  class gmb_vec_int_test_fext extends gmb_vec_int_test;
    localparam int Window = 3;
    localparam real GainTolerance = 1.0;

    function new(gmb_tb_env env, gmb_vec_env vec, gmb_vec_int_fext fext,
                 gmb_vec_int_descriptors descriptors);
      super.new(env, vec, fext, descriptors);
      min_checks = 4 * 2 * Window * 4096;
    endfunction

    task body();
      real without_db[Lines];
      real with_db   [Lines];
      int  all = 4'hf;

      setup_lines(all);
      zero_forcing(all);
      setup_canceller();
      vec.write_dir(DirUs, RegVecMask, all);
      for (int line = 0; line < Lines; line++) fext.coupled[line] = 1;
      for (int line = 0; line < Lines; line++) env.enable_line(line);
      for (int line = 0; line < Lines; line++) env.wait_dmp_symbols(line, 1);
      descriptors.steady = 1;

      measure(all, Window, without_db);
      load_coefficients(all);
      measure(all, Window, with_db);

      for (int line = 0; line < Lines; line++) begin
        real gain = without_db[line] - with_db[line];
        real expected = predicted_db(line, all, 0) - predicted_db(line, all, 1);
        $display("GMB-VEC-FIGURE snr_gain_line%0d %.2f dB", line, gain);
        gmb_tb_log::note($sformatf(
                         "line %0d: error power %.2f dB without and %.2f dB with coefficients, tables %.2f and %.2f (%.2f dB)",
                         line,
                         without_db[line],
                         with_db[line],
                         predicted_db(
                             line, all, 0
                         ),
                         predicted_db(
                             line, all, 1
                         ),
                         expected
                         ));
        if (gain < expected - GainTolerance || gain > expected + GainTolerance)
          gmb_tb_log::error(
              $sformatf("line %0d: SNR gain %.2f dB, the tables give %.2f dB", line, gain, expected
              ));
      end

      descriptors.steady = 0;
      env.drain();
      check_delivery(all, all, "with the canceller in line");
      check_canceller(all, "with the canceller in line");
      fold_vectoring();
    endtask
  endclass

  // Line 3 leaves the vectored set and retrains at N = 512, lines 0 to 2 stay vectored at 8,192
  class gmb_vec_int_test_retrain extends gmb_vec_int_test;
    localparam int SmallLog2n = 9;
    localparam int SmallSymbols = 12;
    localparam int Victim = 3;
    int small_ce;

    function new(gmb_tb_env env, gmb_vec_env vec, gmb_vec_int_fext fext,
                 gmb_vec_int_descriptors descriptors, int small_ce);
      super.new(env, vec, fext, descriptors);
      min_checks = SmallSymbols * 256 + 3 * 4096;
      this.small_ce = small_ce;
    endfunction

    task body();
      int all = 4'hf;
      int others = all & ~(1 << Victim);
      int seq;
      int value;
      int symbols_before[Lines];
      real with_db[Lines];

      setup_lines(all);
      zero_forcing(others);
      setup_canceller();
      vec.write_dir(DirUs, RegVecMask, all);
      for (int line = 0; line < Lines; line++) fext.coupled[line] = 1;
      for (int line = 0; line < Lines; line++) env.enable_line(line);
      load_coefficients(others);
      for (int line = 0; line < Lines; line++) env.wait_dmp_symbols(line, 1);
      descriptors.steady = 1;

      // Victim leaves the canceller, then the line card, before its tables change
      vec.write_dir(DirUs, RegVecMask, others);
      env.wait_fft_symbols(Victim, 2);
      fext.coupled[Victim] = 0;
      env.held_write(Victim, env.regs.ctrl, 0, 0, "disable for retraining");
      while (env.mon.dmp_symbols[Victim] != env.mon.fft_symbols[Victim]) @(negedge env.vif.clk);
      env.cycles(20000);
      for (int line = 0; line < Lines; line++) symbols_before[line] = env.mon.dmp_symbols[line];

      // New frame, TEQ bank, loading and coefficients of the victim
      gmb_tb_cover::hit("vec_int_retrain_512");
      env.channel(Victim, SmallLog2n, small_ce, 2, 40.0);
      env.write_frame(Victim, SmallLog2n, small_ce);
      env.write_teq(Victim, 1, taps_other(), 16);
      env.line_wr(Victim, env.regs.cmd, env.regs.cmd_bank_switch);
      env.write_loading(Victim, 1, SmallLog2n);
      env.write_coefs_channel(Victim, SmallLog2n);
      env.line_rd(Victim, env.regs.seq, seq);
      env.line_wr(Victim, env.regs.load_swap, (seq + 1) & SeqMask);
      env.enable_line(Victim);

      // Its small symbols pass the canceller beside the vectored sets
      measure(others, 2, with_db);
      env.wait_dmp_symbols(Victim, SmallSymbols);
      for (int line = 0; line < Lines; line++)
        if (line != Victim) begin
          real expected = predicted_db(line, others, 1);
          $display("GMB-VEC-FIGURE error_power_line%0d %.2f dB", line, with_db[line]);
          if (with_db[line] > expected + 1.0)
            gmb_tb_log::error($sformatf(
                              "line %0d: error power %.2f dB beside the retraining of line %0d, tables %.2f dB",
                              line,
                              with_db[line],
                              Victim,
                              expected
                              ));
          if (env.mon.dmp_symbols[line] <= symbols_before[line])
            gmb_tb_log::error($sformatf("line %0d sent no symbol during the retraining", line));
        end
      if (env.mon.fft_symbols[Victim] < SmallSymbols + 2)
        gmb_tb_log::error($sformatf(
                          "retrained line sent %0d data symbols", env.mon.fft_symbols[Victim]));

      descriptors.steady = 0;
      env.drain();
      // The victim's symbol open at its disable is abandoned and counts as dropped
      check_delivery(all, others, "while one line retrained");
      check_canceller(others, "while one line retrained");
      vec.read_dir(DirUs, RegLate + 4 * Victim, value);
      vec.read_dir(DirUs, RegSize + 4 * Victim, value);
      fold_vectoring();
    endtask
  endclass

  function automatic gmb_vec_int_test make_int_test(string name, gmb_tb_env env, gmb_vec_env vec,
                                                    gmb_vec_int_fext fext,
                                                    gmb_vec_int_descriptors descriptors);
    gmb_vec_int_test_fext    fext_test;
    gmb_vec_int_test_retrain retrain_test;
    case (name)
      "vec_int_fext": begin
        fext_test = new(env, vec, fext, descriptors);
        return fext_test;
      end
      "vec_int_retrain_512": begin
        retrain_test = new(env, vec, fext, descriptors, 64);
        return retrain_test;
      end
      "vec_int_retrain_512_ce0": begin
        retrain_test = new(env, vec, fext, descriptors, 0);
        return retrain_test;
      end
      default: return null;
    endcase
  endfunction

endpackage
