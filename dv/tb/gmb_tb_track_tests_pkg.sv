// Top-level tests of the pilot loop closed through the VCXO

package gmb_tb_track_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;

  localparam real LockTarget = 100.0;
  localparam real PhaseTarget = 0.01;
  localparam real PilotSnrDb = 30.0;
  localparam int DataBits = 4;

  class gmb_test_track extends gmb_tb_test;
    int  line_log2n;
    int  line_ce;
    int  after_lock;
    bit  need_requests;
    bit  judge_phase;
    real offset_ppm    [4];
    int  lock_symbol   [4];
    bit  locked        [4];

    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 12;
      line_ce = 640;
      after_lock = 40;
      need_requests = 1;
      judge_phase = 1;
      min_checks = 50_000;
      foreach (lock_symbol[line]) begin
        lock_symbol[line] = -1;
        locked[line] = 0;
        offset_ppm[line] = 0.0;
      end
    endfunction

    function int reg_of(string name);
      return env.regs.get(name);
    endfunction

    function int gain_of(real scale, real loop_gain);
      real drift = 1e-8 * real'((1 << line_log2n) + line_ce);
      return int'(scale * loop_gain / drift + 0.5);
    endfunction

    // Pilots at N/8 and N/4, gains of the tracker document for this frame, lock interrupt only
    task setup_tracker(int line);
      int size = 1 << line_log2n;
      env.line_wr(line, reg_of("GMB_TRK_PILOT0"), (size / 8) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(line, reg_of("GMB_TRK_PILOT1"), (size / 4) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(line, reg_of("GMB_TRK_KA"), gain_of(128.0, 1.0 / 2));
      env.line_wr(line, reg_of("GMB_TRK_KP_WIDE"), gain_of(256.0, 1.0 / 4));
      env.line_wr(line, reg_of("GMB_TRK_KI_WIDE"), gain_of(4096.0, 1.0 / 64));
      env.line_wr(line, reg_of("GMB_TRK_KP_NARROW"), gain_of(256.0, 1.0 / 8));
      env.line_wr(line, reg_of("GMB_TRK_KI_NARROW"), gain_of(4096.0, 1.0 / 256));
      env.line_wr(line, env.regs.line_irq_enable, reg_of("GMB_LINE_IRQ_LOCK_MASK") | reg_of(
                  "GMB_LINE_IRQ_LOCK_LOST_MASK"));
    endtask

    // Source, frame, loading (2 bits on the pilots) and coefficients for the early start
    task setup_source(int line, real ppm);
      int size = 1 << line_log2n;
      gmb_taps_t taps = taps_pass();
      offset_ppm[line] = ppm;
      gmb_vcxo_config(line, ppm);
      gmb_trs_config(line, line_log2n, line_ce, DataBits, size / 8, size / 4, PilotSnrDb,
                     env.seed * 13 + line);
      env.afe.track_source[line] = 1;
      env.channel(line, line_log2n, line_ce, 0, 200.0);
      for (int bank = 0; bank < 2; bank++)
        for (int tone = 0; tone < size / 2; tone++) begin
          int bits;
          int re;
          int im;
          bits = (tone >= 1 && tone <= size / 2 - 2) ? DataBits : 0;
          if (tone == size / 8 || tone == size / 4) bits = 2;
          env.bits[line][bank][tone] = bits;
        end
      env.setup_line(line, line_log2n, line_ce, taps, 16, 0);
      write_coefs(line, -real'(line_ce / 2));
    endtask

    task write_coefs(int line, real delay);
      for (int tone = 0; tone < (1 << (line_log2n - 1)); tone++) begin
        int cr;
        int ci;
        int e;
        gmb_trs_feq_coef(line, tone, env.teq_taps[line], env.teq_shift[line], delay, cr, ci, e);
        env.write_coef(line, tone, cr, ci, e);
      end
    endtask

    // Lock interrupt of each line, with the symbol count that the tracker shows at the pulse
    task watch_lock(int lines, int limit_symbols);
      int irq_status;
      int symbols;
      int done = 0;
      int lock_mask = reg_of("GMB_LINE_IRQ_LOCK_MASK");
      while (done < lines) begin
        bit any_late = 0;
        @(posedge env.vif.irq or posedge env.vif.clk);
        if (env.vif.irq !== 1'b1) begin
          for (int line = 0; line < lines; line++)
          if (!locked[line] && env.mon.fft_symbols[line] > limit_symbols) any_late = 1;
          if (any_late) break;
          continue;
        end
        for (int line = 0; line < lines; line++) begin
          if (locked[line]) continue;
          env.line_rd(line, env.regs.line_irq_status, irq_status);
          if ((irq_status & lock_mask) == 0) continue;
          env.line_rd(line, reg_of("GMB_TRK_SYMBOLS"), symbols);
          lock_symbol[line] = symbols;
          locked[line] = 1;
          done++;
          env.line_wr(line, env.regs.line_irq_enable, reg_of("GMB_LINE_IRQ_LOCK_LOST_MASK"));
          gmb_tb_log::note($sformatf("line %0d locked, SYMBOLS %0d", line, symbols));
        end
        while (env.vif.irq === 1'b1 && done < lines) @(posedge env.vif.clk);
      end
      for (int line = 0; line < lines; line++)
        if (!locked[line])
          gmb_tb_log::error($sformatf(
                            "line %0d: no lock interrupt within %0d symbols", line, limit_symbols));
    endtask

    // Coefficients for the window the loop holds, written with every stream idle
    task retune(int lines);
      env.drain();
      for (int line = 0; line < lines; line++) begin
        real held = gmb_track_held_delay(line);
        if (held != held) begin
          gmb_tb_log::error($sformatf("line %0d: no capture symbol was measured", line));
          held = 0.0;
        end
        gmb_tb_log::note($sformatf("line %0d: held delay %.4f sample", line, held));
        write_coefs(line, held);
        env.mon.decision_track[line] = 1;
        env.mon.decision_check[line] = 1;
        env.mon.decision_seq_base[line] = 0;
      end
      for (int line = 0; line < lines; line++) env.afe.start(line, 0);
    endtask

    // Lock figures, requests and the port checks of every tracked line
    task judge(int lines);
      int value;
      int after;
      int lost;
      int model_lock;
      int updates;
      int requests;
      int locks;
      int losses;
      real rms;
      real mean;
      longint total_requests = 0;

      for (int line = 0; line < lines; line++) begin
        gmb_track_result(line, model_lock, after, rms, mean, lost);
        gmb_track_counts(line, updates, requests, locks, losses);
        total_requests += requests;
        $display("GMB-TRK n=%0d ce=%0d line=%0d offset_ppm=%0.1f lock_symbols=%0d rms_phase=%.4f",
                 1 << line_log2n, line_ce, line, offset_ppm[line], lock_symbol[line], rms);
        gmb_tb_log::note($sformatf(
                         "line %0d: model lock at %0d, %0d symbols after it, mean error %.4f, %0d updates, %0d requests",
                         line,
                         model_lock,
                         after,
                         mean,
                         updates,
                         requests
                         ));
        if (!locked[line] || lock_symbol[line] > int'(LockTarget))
          gmb_tb_log::error($sformatf(
                            "line %0d: lock at symbol %0d, the target is %0d",
                            line,
                            lock_symbol[line],
                            int'(LockTarget)
                            ));
        if (after < after_lock / 2)
          gmb_tb_log::error($sformatf("line %0d: only %0d symbols measured after lock", line, after
                            ));
        if (judge_phase && !(rms < PhaseTarget))
          gmb_tb_log::error($sformatf(
                            "line %0d: RMS phase error %.4f sample after lock, the target is %.2f",
                            line,
                            rms,
                            PhaseTarget
                            ));
        if (lost != 0 || losses != 0)
          gmb_tb_log::error($sformatf("line %0d: lock lost after lock", line));
        if (env.mon.line_decisions[line] == 0)
          gmb_tb_log::error($sformatf("line %0d: no decision was compared", line));
        env.line_rd(line, env.regs.line_irq_status, value);
        if (value & reg_of("GMB_LINE_IRQ_LOCK_LOST_MASK"))
          gmb_tb_log::error($sformatf("line %0d: LOCK_LOST interrupt", line));
      end

      if (need_requests && total_requests == 0)
        gmb_tb_log::error("the tracker requested no slip or stuff, so none was checked");
      if (env.mon.decision_errors != 0)
        gmb_tb_log::error($sformatf(
                          "%0d of %0d decisions after lock differ from the transmitted points",
                          env.mon.decision_errors,
                          env.mon.decisions
                          ));
      env.global_rd(env.regs.afe_overrun_count, value);
      expect_field("AFE_OVERRUN_COUNT", value, 0);
      if (env.afe.refused_cycles != 0)
        gmb_tb_log::error(
            $sformatf("s_afe_tready low for %0d cycles with a beat waiting", env.afe.refused_cycles
            ));
    endtask

    task run_lines(int lines);
      for (int line = 0; line < lines; line++) setup_tracker(line);
      for (int line = 0; line < lines; line++) env.enable_line(line, env.regs.ctrl_track);
      watch_lock(lines, 100 + 4);
      retune(lines);
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, after_lock);
      judge(lines);
    endtask

    // The sign of the offset is bit 1 of the testbench seed, which seeds 1 and 2 set differently
    task body();
      void'($value$plusargs("TRACK_LOG2N=%d", line_log2n));
      void'($value$plusargs("TRACK_CE=%d", line_ce));
      setup_source(0, ((env.seed >>> 1) & 1) ? 100.0 : -100.0);
      run_lines(1);
    endtask
  endclass

  // Every line tracks its own VCXO, up to 200 ppm fast, the correlator running on line 1
  class gmb_test_track_lines extends gmb_test_track;
    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 10;
      line_ce = 128;
      after_lock = 24;
      need_requests = 0;
      judge_phase = 0;
    endfunction

    task body();
      real ppm[4] = '{200.0, 150.0, -100.0, 60.0};
      int lines = env.build.num_lines;
      for (int line = 0; line < lines; line++) setup_source(line, ppm[line]);
      if (lines > 1) begin
        env.line_wr(1, env.regs.get("GMB_COR_CFG0"), 8 | (16 << 8) | (4 << 16));
        env.line_wr(1, env.regs.get("GMB_COR_CFG1"), 2 << 16);
      end
      fork
        run_lines(lines);
        if (lines > 1) begin
          env.wait_fft_symbols(1, 3);
          env.line_wr(1, env.regs.get("GMB_COR_CMD"), env.regs.get("GMB_COR_CMD_START_MASK"));
          gmb_tb_cover::hit("track_with_correlator");
        end
      join
    endtask
  endclass

  // Lock target at one frame size on every line of the build, outside CI. Line 0 takes the sign of
  // the track test, and the sign alternates from line to line.
  class gmb_test_track_full extends gmb_test_track;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 20_000;
    endfunction

    task body();
      int lines = env.build.num_lines;
      real sign = ((env.seed >>> 1) & 1) ? 1.0 : -1.0;
      void'($value$plusargs("TRACK_LOG2N=%d", line_log2n));
      void'($value$plusargs("TRACK_CE=%d", line_ce));
      void'($value$plusargs("TRACK_LINES=%d", lines));
      for (int line = 0; line < lines; line++) begin
        setup_source(line, sign * 100.0);
        sign = -sign;
      end
      // At N = 512 the window drifts 0.055 sample per symbol and acquisition pulls it in before a
      // slip is due, so requests are only demanded at the large sizes
      need_requests = line_log2n >= 13;
      run_lines(lines);
    endtask
  endclass

  function automatic gmb_tb_test make_track_test(string name, gmb_tb_env env);
    gmb_test_track track;
    gmb_test_track_lines track_lines;
    gmb_test_track_full track_full;
    case (name)
      "track": begin
        track = new(env);
        return track;
      end
      "track_lines": begin
        track_lines = new(env);
        return track_lines;
      end
      "track_n16k_ce0", "track_n16k_ce1280", "track_n8k", "track_n512": begin
        track_full = new(env);
        return track_full;
      end
      default: return null;
    endcase
  endfunction

endpackage
