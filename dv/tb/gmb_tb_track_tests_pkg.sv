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
    bit  check_decisions;
    real offset_ppm      [4];
    int  lock_symbol     [4];
    bit  locked          [4];
    int  pilot_k         [2];
    real pilot_full_scale[2];
    int  data_headroom;
    int  line_teq_shift;

    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 12;
      line_ce = 640;
      after_lock = 40;
      need_requests = 1;
      judge_phase = 1;
      check_decisions = 1;
      min_checks = 50_000;
      foreach (lock_symbol[line]) begin
        lock_symbol[line] = -1;
        locked[line] = 0;
        offset_ppm[line] = 0.0;
      end
      pilot_k = '{0, 0};
      pilot_full_scale = '{0.0, 0.0};
      data_headroom = 1;
      line_teq_shift = 16;
    endfunction

    // Pilots at N/8 and N/4 unless the test places them
    function int pilot_of(int pilot);
      int size = 1 << line_log2n;
      if (pilot_k[pilot] != 0) return pilot_k[pilot];
      return pilot == 0 ? size / 8 : size / 4;
    endfunction

    function int reg_of(string name);
      return env.regs.get(name);
    endfunction

    function int gain_of(real scale, real loop_gain);
      real drift = 1e-8 * real'((1 << line_log2n) + line_ce);
      return int'(scale * loop_gain / drift + 0.5);
    endfunction

    // Pilots, gains of the tracker document for this frame, lock interrupt only
    task setup_tracker(int line);
      write_pilot_registers(line);
      setup_gains(line);
    endtask

    task write_pilot_registers(int line);
      int enable = reg_of("GMB_TRK_PILOT_ENABLE_MASK");
      env.line_wr(line, reg_of("GMB_TRK_PILOT0"), pilot_of(0) | enable);
      env.line_wr(line, reg_of("GMB_TRK_PILOT1"), pilot_of(1) | enable);
    endtask

    task setup_gains(int line);
      env.line_wr(line, reg_of("GMB_TRK_KA"), gain_of(128.0, 1.0 / 4));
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
      gmb_trs_config(line, line_log2n, line_ce, DataBits, pilot_of(0), pilot_of(1), PilotSnrDb,
                     env.seed * 13 + line);
      if (data_headroom > 1) gmb_trs_headroom(line, data_headroom);
      for (int pilot = 0; pilot < 2; pilot++)
        if (pilot_full_scale[pilot] > 0.0)
          gmb_trs_pilot_scale(line, pilot, pilot_full_scale[pilot]);
      env.afe.track_source[line] = 1;
      env.channel(line, line_log2n, line_ce, 0, 200.0);
      for (int bank = 0; bank < 2; bank++)
        for (int tone = 0; tone < size / 2; tone++) begin
          int bits;
          int re;
          int im;
          bits = (tone >= 1 && tone <= size / 2 - 2) ? DataBits : 0;
          if (tone == pilot_of(0) || tone == pilot_of(1)) bits = 2;
          // A pilot raised above the data points is no point of the loading
          if (tone == pilot_of(0) && pilot_full_scale[0] > 0.0) bits = 0;
          if (tone == pilot_of(1) && pilot_full_scale[1] > 0.0) bits = 0;
          env.bits[line][bank][tone] = bits;
        end
      env.setup_line(line, line_log2n, line_ce, taps, line_teq_shift, 0);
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
        env.mon.decision_track[line] = check_decisions;
        env.mon.decision_check[line] = check_decisions;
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
        int  gear;
        int  capture;
        int  capture_first;
        real model_rms;
        gmb_track_result(line, model_lock, after, model_rms, mean, lost);
        gmb_track_counts(line, updates, requests, locks, losses);
        total_requests += requests;
        gmb_tb_log::note($sformatf(
                         "line %0d: model lock at %0d, %0d symbols after it, RMS %.4f, mean error %.4f, %0d updates, %0d requests",
                         line,
                         model_lock,
                         after,
                         model_rms,
                         mean,
                         updates,
                         requests
                         ));

        // The figure starts after the block's own lock symbol and takes the capture symbols from
        // the block's gear lengths. Symbol boundaries and moves still come from the block model.
        env.line_rd(line, reg_of("GMB_TRK_GEAR"), gear);
        env.line_rd(line, reg_of("GMB_TRK_CAPTURE"), capture);
        capture_first = 2 + (gear & 255);
        gmb_track_rtl_meter(line, lock_symbol[line], capture_first, 1 << (capture & 7), after, rms,
                            mean);
        $display("GMB-TRK n=%0d ce=%0d line=%0d offset_ppm=%0.1f lock_symbols=%0d rms_phase=%.4f",
                 1 << line_log2n, line_ce, line, offset_ppm[line], lock_symbol[line], rms);
        gmb_tb_log::note($sformatf(
                         "line %0d: capture symbols %0d to %0d, %0d symbols after lock, mean error %.4f",
                         line,
                         capture_first,
                         capture_first + (1 << (capture & 7)) - 1,
                         after,
                         mean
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
        if (check_decisions && env.mon.line_decisions[line] == 0)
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

    // The same number of symbols on every line, counted from one point
    task wait_after_lock(int lines);
      int target[4];
      for (int line = 0; line < lines; line++)
        target[line] = env.mon.dmp_symbols[line] + after_lock;
      for (int line = 0; line < lines; line++)
        while (env.mon.dmp_symbols[line] < target[line]) @(negedge env.vif.clk);
    endtask

    // TRACK may follow the pilot writes at once, because the loop waits for their coefficient jobs
    task run_lines(int lines);
      for (int line = 0; line < lines; line++) setup_tracker(line);
      for (int line = 0; line < lines; line++) env.enable_line(line, env.regs.ctrl_track);
      watch_lock(lines, 100 + 4);
      retune(lines);
      wait_after_lock(lines);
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
      int  lines = env.build.num_lines;
      int  forced_sign;
      real sign = ((env.seed >>> 1) & 1) ? 1.0 : -1.0;
      if ($value$plusargs("TRACK_SIGN=%d", forced_sign)) sign = forced_sign < 0 ? -1.0 : 1.0;
      void'($value$plusargs("TRACK_LOG2N=%d", line_log2n));
      void'($value$plusargs("TRACK_CE=%d", line_ce));
      void'($value$plusargs("TRACK_LINES=%d", lines));
      for (int line = 0; line < lines; line++) begin
        setup_source(line, sign * 100.0);
        sign = -sign;
      end
      // At N = 512 the window drifts 0.055 sample per symbol and acquisition pulls it in before a
      // slip is due, so requests are only demanded at the large sizes
      need_requests   = line_log2n >= 13;

      // Without a cyclic extension the held window overlaps the next symbol by the held delay,
      // a few samples, and data decisions see interference that the loop is not there to remove
      check_decisions = line_ce != 0;
      run_lines(lines);
    endtask
  endclass

  // Tracker requests dropped by control while a correlation job runs, and their expiry. Gains
  // of zero leave the framer alone to follow the drift, so requests come every two to three
  // symbols.
  class gmb_test_track_expiry extends gmb_test_track;
    bit stop_watch;
    int accepted[4];
    int dropped[4];
    int requests[4];

    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 11;
      line_ce = 64;
      min_checks = 5_000;
      foreach (accepted[line]) begin
        accepted[line] = 0;
        dropped[line]  = 0;
        requests[line] = 0;
      end
    endfunction

    task setup_free_running(int line);
      int size = 1 << line_log2n;
      env.line_wr(line, reg_of("GMB_TRK_PILOT0"), (size / 8) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(line, reg_of("GMB_TRK_PILOT1"), (size / 4) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(line, reg_of("GMB_TRK_GEAR"), 0);
      env.line_wr(line, reg_of("GMB_TRK_CAPTURE"), 0);
      env.line_wr(line, reg_of("GMB_TRK_KA"), 0);
      env.line_wr(line, reg_of("GMB_TRK_KP_WIDE"), 0);
      env.line_wr(line, reg_of("GMB_TRK_KI_WIDE"), 0);
      env.line_wr(line, reg_of("GMB_TRK_KP_NARROW"), 0);
      env.line_wr(line, reg_of("GMB_TRK_KI_NARROW"), 0);
    endtask

    // Every request from the tracker's and the line's STATUS, timed by SYMBOLS. An accepted
    // request clears at the period start of q + 2, before the update of q + 1, and a dropped one
    // at the period start of q + 3, before the update of q + 2. The poll sleeps between rounds so
    // that the test's own accesses get the bus.
    task watch_requests(int lines);
      int pending_mask = reg_of(
          "GMB_TRK_STATUS_SLIP_PENDING_MASK"
      ) | reg_of(
          "GMB_TRK_STATUS_STUFF_PENDING_MASK"
      );
      int slip_mask = reg_of("GMB_TRK_STATUS_SLIP_PENDING_MASK");
      int previous[4] = '{0, 0, 0, 0};
      int rise_symbols[4] = '{0, 0, 0, 0};
      int earliest[4] = '{0, 0, 0, 0};
      bit line_seen[4];
      bit busy_seen[4];
      while (!stop_watch) begin
        env.cycles(16);
        for (int line = 0; line < lines; line++) begin
          int symbols_before;
          int symbols_after;
          int tracker;
          int status;
          int cor;
          int pending;
          env.line_rd(line, reg_of("GMB_TRK_SYMBOLS"), symbols_before);
          env.line_rd(line, reg_of("GMB_TRK_STATUS"), tracker);
          env.line_rd(line, env.regs.status, status);
          env.line_rd(line, env.regs.cor_status, cor);
          env.line_rd(line, reg_of("GMB_TRK_SYMBOLS"), symbols_after);
          if (symbols_before != symbols_after) continue;
          pending = tracker & pending_mask;

          if (previous[line] == 0 && pending != 0) begin
            requests[line]++;
            if (symbols_before < earliest[line])
              gmb_tb_log::error($sformatf(
                                "line %0d: request with SYMBOLS %0d, the earliest allowed is %0d",
                                line,
                                symbols_before,
                                earliest[line]
                                ));
            rise_symbols[line] = symbols_before;
            line_seen[line] = 0;
            busy_seen[line] = 0;
          end
          if (pending != 0) begin
            int line_pending = (pending & slip_mask) ? env.regs.status_slip_pending :
                env.regs.status_stuff_pending;
            if (status & line_pending) line_seen[line] = 1;
            if (cor & env.regs.cor_status_busy) busy_seen[line] = 1;
          end
          if (previous[line] != 0 && pending == 0) begin
            if (line_seen[line]) begin
              accepted[line]++;
              if (symbols_before != rise_symbols[line])
                gmb_tb_log::error($sformatf(
                                  "line %0d: accepted request of SYMBOLS %0d cleared at SYMBOLS %0d",
                                  line,
                                  rise_symbols[line],
                                  symbols_before
                                  ));
              earliest[line] = rise_symbols[line] + 2;
            end else begin
              dropped[line]++;
              gmb_tb_cover::hit("track_request_forgotten");
              if (!busy_seen[line])
                gmb_tb_log::error($sformatf(
                                  "line %0d: request of SYMBOLS %0d dropped with the correlator idle",
                                  line,
                                  rise_symbols[line]
                                  ));
              if (symbols_before != rise_symbols[line] + 1)
                gmb_tb_log::error($sformatf(
                                  "line %0d: dropped request of SYMBOLS %0d forgotten at SYMBOLS %0d",
                                  line,
                                  rise_symbols[line],
                                  symbols_before
                                  ));
              earliest[line] = rise_symbols[line] + 3;
            end
          end
          previous[line] = pending;
        end
      end
    endtask


    task body();
      int lines = (env.build.num_lines > 1) ? 2 : 1;
      int cfg0;
      int cfg1;
      for (int line = 0; line < lines; line++) begin
        setup_source(line, line == 0 ? 171.0 : -171.0);
        setup_free_running(line);
      end
      stop_watch = 0;
      fork
        watch_requests(lines);
      join_none
      for (int line = 0; line < lines; line++) env.enable_line(line, env.regs.ctrl_track);
      env.wait_fft_symbols(0, 14);

      // A job on line 0 that outlasts the test. The model cannot tell on which side of the job's
      // end a request lands, so the end is never reached. The start is written with the line
      // quiet for longer than an update, so every request before it has reached control.
      cfg0 = 8 | (16 << env.regs.cor_cfg0_window_shift) | (4 << env.regs.cor_cfg0_delays_shift);
      cfg1 = 6 << env.regs.cor_cfg1_periods_log2_shift;
      env.line_wr(0, env.regs.cor_cfg0, cfg0);
      env.line_wr(0, env.regs.cor_cfg1, cfg1);
      env.held_write(0, env.regs.cor_cmd, env.regs.cor_cmd_start, 0, "COR_CMD.START", 2000);
      env.wait_fft_symbols(0, 14);
      stop_watch = 1;
      env.cycles(400);

      for (int line = 0; line < lines; line++)
        gmb_tb_log::note($sformatf(
                         "line %0d: %0d requests seen, %0d accepted, %0d dropped and forgotten",
                         line,
                         requests[line],
                         accepted[line],
                         dropped[line]
                         ));
      if (accepted[0] < 3) gmb_tb_log::error("line 0: fewer than 3 accepted requests");
      if (dropped[0] < 2) gmb_tb_log::error("line 0: fewer than 2 requests dropped during the job");
      for (int line = 1; line < lines; line++) begin
        if (accepted[line] < 5)
          gmb_tb_log::error($sformatf("line %0d: fewer than 5 accepted requests", line));
        if (dropped[line] != 0)
          gmb_tb_log::error(
              $sformatf("line %0d: %0d requests dropped by another line's job", line, dropped[line]
              ));
      end
    endtask
  endclass

  // Beats dropped at a full Goertzel queue. The line runs a noiseless periodic signal, so every
  // measured symbol gives the same bins, T stays 0 and no port shows whether a symbol was
  // measured. Only SYMBOLS and DROPS tell, and the loop is restarted afterwards to bring the
  // model back in step.
  class gmb_test_track_drops extends gmb_test_track;
    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 9;
      line_ce = 0;
      min_checks = 2_000;
    endfunction

    task read_bins(int line, output int bin_words[8]);
      for (int word = 0; word < 8; word++)
        env.line_rd(line, reg_of("GMB_TRK_BIN0_RE") + 4 * word, bin_words[word]);
    endtask

    task body();
      int size = 1 << line_log2n;
      int burst_symbols = env.build.line_card ? 6 : 40;
      int status;
      int drops_before;
      int drops_after;
      int drops_end;
      int symbols_before;
      int symbols_after;
      int updates_before;
      int updates_after;
      int requests;
      int locks;
      int losses;
      int bins_before[8];
      int bins_after[8];
      longint beats_before;
      longint kept_samples;
      int lost;

      env.channel(0, line_log2n, line_ce, 0, 40.0);
      gmb_trn_config(0, line_log2n, line_ce, 0, 200.0, env.seed * 11);
      env.afe.training_source[0] = 1;
      env.setup_line(0, line_log2n, line_ce, taps_pass(), 16, 0);
      env.line_wr(0, reg_of("GMB_TRK_PILOT0"), (size / 8) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(0, reg_of("GMB_TRK_PILOT1"), (size / 4) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 0);
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 0);
      env.line_wr(0, reg_of("GMB_TRK_LOCK"), 1 | (4 << 8));
      env.enable_line(0, env.regs.ctrl_track);
      env.wait_fft_symbols(0, 6);

      // Locked with every symbol measured, the model in step
      env.drain();
      env.line_rd(0, reg_of("GMB_TRK_STATUS"), status);
      expect_field("tracker STATUS.GEAR before the burst", status & 7, 5);
      expect_field("tracker STATUS.LOCKED before the burst", (status >> 3) & 1, 1);
      env.line_rd(0, reg_of("GMB_TRK_DROPS"), drops_before);
      expect_field("DROPS at the contracted rate", drops_before, 0);
      env.line_rd(0, reg_of("GMB_TRK_SYMBOLS"), symbols_before);
      read_bins(0, bins_before);
      gmb_track_counts(0, updates_before, requests, locks, losses);

      // Beats at the fastest rate the TEQ can deliver them, every 8 cycles in the CPE and every 2
      // in the line card. Faster beats would only pile up in the driver.
      beats_before = env.mon.afe_beats[0];
      env.afe.min_spacing = 1;
      env.afe.forced_period_q16[0] = (env.build.line_card ? 2 : 8) * 65536;
      env.afe.start(0, 0);
      env.wait_fft_symbols(0, burst_symbols);
      env.hold_line(0, 3000);
      env.afe.min_spacing = 10;
      env.afe.forced_period_q16[0] = 0;
      kept_samples = (env.mon.afe_beats[0] - beats_before) * env.build.samples_per_beat;

      // Read in traffic, where the model leaves these words to the testbench
      env.line_rd(0, reg_of("GMB_TRK_DROPS"), drops_after);
      env.line_rd(0, reg_of("GMB_TRK_SYMBOLS"), symbols_after);
      read_bins(0, bins_after);
      gmb_track_counts(0, updates_after, requests, locks, losses);
      lost = (updates_after - updates_before) - (symbols_after - symbols_before);
      gmb_tb_log::note($sformatf(
                       "burst: %0d kept samples, DROPS %0d, %0d symbols measured of %0d",
                       kept_samples,
                       drops_after,
                       symbols_after - symbols_before,
                       updates_after - updates_before
                       ));
      if (drops_after == 0) gmb_tb_log::error("DROPS stayed 0 with the Goertzel queue overrun");
      if (drops_after > kept_samples)
        gmb_tb_log::error(
            $sformatf(
            "DROPS %0d exceeds the %0d kept samples of the burst", drops_after, kept_samples));
      if (lost < 1) gmb_tb_log::error("every symbol of the burst was measured despite the drops");
      if (drops_after < lost * env.build.samples_per_beat)
        gmb_tb_log::error($sformatf(
                          "%0d symbols not measured, but DROPS is only %0d", lost, drops_after));
      // In the CPE every symbol end adds four cycles of bin work and a dropped beat frees eight,
      // so the queue overflows at most once per symbol and each lost symbol lost one beat. The
      // hold can stop the AFE inside a symbol that has already lost its beat, and that symbol
      // only ends after the restart below, so it may add one beat to DROPS here.
      if (env.build.samples_per_beat == 2 && drops_after != 2 * lost &&
          drops_after != 2 * (lost + 1))
        gmb_tb_log::error($sformatf(
                          "DROPS %0d, but %0d symbols were not measured, each should lose one beat",
                          drops_after,
                          lost
                          ));
      foreach (bins_before[word])
        if (bins_after[word] != bins_before[word])
          gmb_tb_log::error($sformatf(
                            "bin word %0d after the burst 0x%08x, before it 0x%08x",
                            word,
                            bins_after[word],
                            bins_before[word]
                            ));
      env.line_rd(0, reg_of("GMB_TRK_STATUS"), status);
      expect_field("tracker STATUS.LOCKED after the burst", (status >> 3) & 1, 1);
      gmb_tb_cover::hit("track_goertzel_drop");

      // A start from idle clears SYMBOLS in both, and from then on the model checks every word
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track);
      env.afe.start(0, 0);
      env.wait_fft_symbols(0, 6);
      env.drain();
      env.line_rd(0, reg_of("GMB_TRK_STATUS"), status);
      env.line_rd(0, reg_of("GMB_TRK_SYMBOLS"), symbols_after);
      read_bins(0, bins_after);
      env.line_rd(0, reg_of("GMB_TRK_DROPS"), drops_end);
      expect_field("DROPS after the contracted rate resumed", drops_end, drops_after);
      if (symbols_after < 4)
        gmb_tb_log::error("the loop measured fewer than 4 symbols after its restart");
    endtask
  endclass

  // The loop's gears and registers in one short run at N = 512: loss of lock into each gear,
  // both pilots alone, mix weights, capture lengths, re-references from bank switches and
  // offsets, tracking off and on, a frame change and a soft reset. The model checks every word,
  // request, slope and interrupt, and the registers at every quiescent point.
  class gmb_test_track_gears extends gmb_test_track;
    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 9;
      line_ce = 40;
      min_checks = 20_000;
    endfunction

    task read_status(output int gear, output bit lock_flag);
      int status;
      env.line_rd(0, reg_of("GMB_TRK_STATUS"), status);
      gear = status & 7;
      lock_flag = (status >> 3) & 1;
    endtask

    // Polled in traffic, with a limit in symbols
    task wait_until(string what, int gear, int locked_value, int limit_symbols);
      int seen_gear;
      bit seen_lock;
      int target = env.mon.fft_symbols[0] + limit_symbols;
      forever begin
        read_status(seen_gear, seen_lock);
        if ((gear < 0 || seen_gear == gear) && (locked_value < 0 || seen_lock == locked_value))
          break;
        if (env.mon.fft_symbols[0] > target) begin
          gmb_tb_log::error($sformatf(
                            "%s: not reached within %0d symbols (GEAR %0d, LOCKED %0d)",
                            what,
                            limit_symbols,
                            seen_gear,
                            seen_lock
                            ));
          break;
        end
        env.cycles(400);
      end
      gmb_tb_log::note($sformatf("%s: GEAR %0d, LOCKED %0d", what, seen_gear, seen_lock));
      gmb_tb_cover::hit($sformatf("track_gears_%s", what));
    endtask

    // Every loop register at a quiescent point, where the model compares them
    task snapshot(bit with_bins = 1);
      int value;
      env.drain();
      for (int word = 16; word <= 25; word++)
        env.line_rd(0, reg_of("GMB_TRK_PILOT0") + 4 * word, value);
      if (with_bins)
        for (int word = 44; word <= 51; word++)
          env.line_rd(0, reg_of("GMB_TRK_PILOT0") + 4 * word, value);
      env.afe.start(0, 0);
    endtask

    task lose_lock(string what, int gear_after);
      env.line_wr(0, reg_of("GMB_TRK_LOSS_THRESH"), 0);
      wait_until({what, "_lost"}, gear_after, 0, 30);
      env.line_wr(0, reg_of("GMB_TRK_LOSS_THRESH"), 1 << 19);
      wait_until({what, "_relocked"}, 5, 1, 80);
    endtask

    // A pilot write drops the update in work and the records still queued, which the model, with
    // no cycle time, cannot tell from updates already made. The line is held quiet for longer than
    // four updates, so no update is pending at the write in the RTL or in the model.
    function int size_of();
      return 1 << line_log2n;
    endfunction

    task write_pilots(bit pilot0, bit pilot1);
      int size = 1 << line_log2n;
      int enable = reg_of("GMB_TRK_PILOT_ENABLE_MASK");
      env.held_write(0, reg_of("GMB_TRK_PILOT0"), (size / 8) | (pilot0 ? enable : 0), 0, "PILOT0",
                     2000);
      env.held_write(0, reg_of("GMB_TRK_PILOT1"), (size / 4) | (pilot1 ? enable : 0), 0, "PILOT1",
                     2000);
    endtask

    function int word_addr(int word);
      return env.regs.line_addr(0, reg_of("GMB_TRK_PILOT0") + 4 * word);
    endfunction

    // The tracker's own judgement of accesses, checked against the specification and the model
    task register_accesses();
      int value;
      int rdata;
      bit slverr;
      int unlisted[7] = '{14, 15, 26, 28, 31, 52, 63};
      env.apb.write_expect(word_addr(3), 257, 1, "MIX of 257");
      env.apb.write_expect(word_addr(9), 8 << 8, 1, "LOCK_COUNT of 0");
      env.apb.write_expect(word_addr(9), 8, 1, "LOSS_COUNT of 0");
      env.apb.write_expect(word_addr(13), 6, 1, "CAPTURE of 6");
      env.apb.write_expect(word_addr(16), 0, 1, "write to STATUS");
      env.apb.write_expect(word_addr(27), 0, 1, "write to DROPS");
      env.apb.write_expect(word_addr(44), 0, 1, "write to BIN0_RE");
      foreach (unlisted[index]) begin
        env.apb.write_expect(word_addr(unlisted[index]), 1, 1, "write to an unlisted word");
        env.apb.read(word_addr(unlisted[index]), rdata, slverr);
        if (!slverr || rdata != 0)
          gmb_tb_log::error(
              $sformatf(
              "read of unlisted word %0d: PSLVERR %0b, data 0x%08x", unlisted[index], slverr, rdata
              ));
      end
      env.apb.transfer(1, word_addr(3), 5, 4'b0011, rdata, slverr);
      if (!slverr) gmb_tb_log::error("MIX write with pstrb 4'b0011 accepted");

      // Bits outside the fields are ignored and read as 0
      env.apb.write_expect(word_addr(3), 32'hFFFF_FE00 | 200, 0, "MIX with high bits");
      env.line_rd(0, reg_of("GMB_TRK_MIX"), value);
      expect_field("MIX read back", value, 200);
      env.apb.write_expect(word_addr(13), 32'hFFFF_FFF8 | 3, 0, "CAPTURE with high bits");
      env.line_rd(0, reg_of("GMB_TRK_CAPTURE"), value);
      expect_field("CAPTURE read back", value, 3);
      for (int word = 0; word <= 13; word++)
        env.line_rd(0, reg_of("GMB_TRK_PILOT0") + 4 * word, value);
      for (int word = 32; word <= 43; word++)
        env.line_rd(0, reg_of("GMB_TRK_PILOT0") + 4 * word, value);
    endtask

    task body();
      int gear;
      bit lock_flag;
      setup_source(0, 100.0);
      setup_tracker(0);
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), 300);
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 96);
      env.line_wr(0, env.regs.line_irq_enable, 0);
      env.write_teq(0, 1, env.teq_taps[0], env.teq_shift[0]);

      // Reset gears from idle to lock
      env.enable_line(0, env.regs.ctrl_track);
      wait_until("first_lock", 5, 1, 104);
      snapshot();

      // Short gears from here on
      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 4 | (6 << 8));
      env.line_wr(0, reg_of("GMB_TRK_LOCK"), 3 | (2 << 8));
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 2);

      // Loss of lock into acquisition, the wide gear and the narrow gear
      lose_lock("loss_to_acquisition", 2);
      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 6 << 8);
      lose_lock("loss_to_wide", 4);
      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 0);
      lose_lock("loss_in_narrow", 5);
      snapshot();

      // Re-references in the narrow gear and in capture
      gmb_tb_log::note("bank switch in the narrow gear");
      env.command(0, env.regs.cmd_bank_switch);
      env.wait_fft_symbols(0, 3);
      gmb_tb_log::note("offset in the narrow gear");
      env.held_write(0, env.regs.offset, 2);
      env.wait_fft_symbols(0, 3);
      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 4 | (6 << 8));
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 5);
      write_pilots(1, 1);
      wait_until("capture_long", 3, -1, 20);
      env.command(0, env.regs.cmd_bank_switch);
      wait_until("capture_long_done", 5, 1, 120);
      snapshot();

      // Each pilot alone, with the mix at both ends
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 1);
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 256);
      write_pilots(0, 1);
      wait_until("pilot1_alone", 5, 1, 60);
      snapshot();
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 0);
      write_pilots(1, 0);
      wait_until("pilot0_alone", 5, 1, 60);
      snapshot();
      write_pilots(0, 0);
      env.wait_fft_symbols(0, 4);
      write_pilots(1, 1);
      wait_until("pilots_back", 5, 1, 60);

      // Tracking off and on, then a start from idle with another VCXO word. The reset gears are
      // back for this, because the short ones lock late on some noise seeds.
      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 16 | (32 << 8));
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 5);
      env.line_wr(0, reg_of("GMB_TRK_LOCK"), 8 | (4 << 8));
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable);
      env.wait_fft_symbols(0, 3);
      read_status(gear, lock_flag);
      expect_field("STATUS.GEAR with TRACK clear", gear, 0);
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), -200 & 16'hFFFF);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track);
      wait_until("track_again", 5, 1, 100);
      snapshot();

      // Register accesses at a quiescent point
      env.drain();
      register_accesses();
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 96);
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 1);
      env.afe.start(0, 0);

      // A frame change restarts the loop, and a soft reset idles it. The source keeps its own
      // extension, so the window then takes parts of two symbols and the loop is not asked to lock.
      env.held_write(0, env.regs.frame, line_log2n | (8 << env.regs.frame_ce_shift));
      env.ce[0] = 8;
      wait_until("frame_change_restart", -1, 0, 10);
      env.wait_fft_symbols(0, 8);
      env.command(0, env.regs.cmd_soft_reset);
      env.wait_fft_symbols(0, 2);
      snapshot();
    endtask
  endclass

  // Starts from idle at both ends of the VCXO word, where the integrator starts at its limit and
  // the word saturates
  class gmb_test_track_limits extends gmb_test_track_gears;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 5_000;
    endfunction

    task body();
      setup_source(0, 100.0);
      setup_tracker(0);
      env.line_wr(0, env.regs.line_irq_enable, 0);
      env.enable_line(0, env.regs.ctrl_track);
      wait_until("first_lock", 5, 1, 100);

      gmb_tb_log::note("start from idle at VCXO_START 0x7FFF");
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable);
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), 16'h7FFF);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track);
      env.wait_fft_symbols(0, 12);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable);
      gmb_tb_log::note("start from idle at VCXO_START 0x8000");
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), 16'h8000);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track);
      env.wait_fft_symbols(0, 12);
      snapshot();

      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable);
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), 0);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track);
      wait_until("after_saturation", 5, 1, 100);
      snapshot();
    endtask
  endclass

  // TRACK set in the first cycle after the second pilot write, just before a period start, so
  // that the symbol there begins while both coefficient jobs still run. The loop must wait two
  // period starts in the block and in the model alike, and then lock as usual. A short extension
  // keeps that first kept sample inside the 330 cycles of the jobs on both builds.
  class gmb_test_track_arm extends gmb_test_track;
    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 9;
      line_ce = 16;
      after_lock = 24;
      need_requests = 0;
      min_checks = 20_000;
    endfunction

    // Stop the line a beat or two before its next period start, with nothing left in flight
    task stop_before_period(int line);
      int left;
      forever begin
        @(negedge env.vif.clk);
        left = gmb_m_period_left(line);
        if (left > 0 && left <= 2 * env.build.samples_per_beat) break;
      end
      env.hold_line(line);
    endtask

    task body();
      int rdata;
      bit slverr;
      int left;
      int ctrl = env.regs.ctrl_enable | env.regs.ctrl_track;
      void'($value$plusargs("TRACK_LOG2N=%d", line_log2n));
      void'($value$plusargs("TRACK_CE=%d", line_ce));
      setup_source(0, ((env.seed >>> 1) & 1) ? 100.0 : -100.0);
      setup_gains(0);
      env.enable_line(0);
      env.wait_fft_symbols(0, 3);

      stop_before_period(0);
      env.line_wr(0, reg_of("GMB_TRK_PILOT0"), pilot_of(0) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.line_wr(0, reg_of("GMB_TRK_PILOT1"), pilot_of(1) | reg_of("GMB_TRK_PILOT_ENABLE_MASK"));
      env.apb.transfer(1, env.regs.line_addr(0, env.regs.ctrl), ctrl, 4'b1111, rdata, slverr, 1);
      if (slverr) gmb_tb_log::error("CTRL write with TRACK refused");
      env.afe.start_now(0);
      left = gmb_m_period_left(0);
      gmb_tb_log::note($sformatf("TRACK set %0d samples before a period start", left));
      gmb_tb_cover::hit("track_set_during_jobs");

      watch_lock(1, 100 + 4);
      retune(1);
      wait_after_lock(1);
      judge(1);
    endtask
  endclass

  // A full-scale pilot on the highest tone, N/2 - 1, from acquisition through lock. The TEQ
  // gains 2^8, so the pilot's cosine peaks at 7/8 of the 24-bit range at the Goertzel input, and
  // the data tones are divided by 8 to fill the rest without clipping. Pilot 0 keeps its level
  // at N/8 for acquisition. The pilot is unloaded, so decisions are not judged.
  class gmb_test_track_top_tone extends gmb_test_track_full;
    function new(gmb_tb_env env);
      super.new(env);
      line_log2n = 9;
      line_ce = 40;
      after_lock = 24;
      data_headroom = 8;
      line_teq_shift = 8;
    endfunction

    task body();
      int  lines = 1;
      real sign = ((env.seed >>> 1) & 1) ? 1.0 : -1.0;
      void'($value$plusargs("TRACK_LOG2N=%d", line_log2n));
      void'($value$plusargs("TRACK_CE=%d", line_ce));
      void'($value$plusargs("TRACK_LINES=%d", lines));
      pilot_k[1] = (1 << (line_log2n - 1)) - 1;
      pilot_full_scale[1] = 0.875;
      for (int line = 0; line < lines; line++) begin
        setup_source(line, sign * 100.0);
        sign = -sign;
      end
      need_requests   = line_log2n >= 13;
      check_decisions = 0;
      run_lines(lines);
    endtask
  endclass

  // Pilot 0 switched off while the loop tracks: the loop restarts on pilot 1 alone, and BIN0 of
  // every later symbol reads 0, as PHASE0 and ERROR0 do
  class gmb_test_track_pilot_off extends gmb_test_track_gears;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 5_000;
    endfunction

    task body();
      int value;
      setup_source(0, -100.0);
      setup_tracker(0);
      env.line_wr(0, env.regs.line_irq_enable, 0);
      env.enable_line(0, env.regs.ctrl_track);
      wait_until("first_lock", 5, 1, 100);
      snapshot();

      write_pilots(0, 1);
      wait_until("pilot1_capture", 3, -1, 10);
      env.wait_fft_symbols(0, 4);

      // Read where the model compares every word, pilot 1's bins among them
      env.drain();
      for (int word = 16; word <= 25; word++)
        env.line_rd(0, reg_of("GMB_TRK_PILOT0") + 4 * word, value);
      for (int word = 44; word <= 51; word++) begin
        env.line_rd(0, reg_of("GMB_TRK_PILOT0") + 4 * word, value);
        if (word < 48) expect_field($sformatf("tracker word %0d with pilot 0 off", word), value, 0);
      end
      env.afe.start(0, 0);

      env.line_wr(0, reg_of("GMB_TRK_MIX"), 0);
      wait_until("pilot1_alone_locked", 5, 1, 80);
      snapshot();
    endtask
  endclass

  // Pilot 1 moved to the highest tone, where the source sends nothing, for eight symbols while
  // the loop tracks on pilot 1 alone, then back and a start from idle at another VCXO word. The
  // steps before it are those of track_gears.
  class gmb_test_track_empty_tone extends gmb_test_track_gears;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 5_000;
    endfunction

    task body();
      int size = 1 << line_log2n;
      int enable = reg_of("GMB_TRK_PILOT_ENABLE_MASK");
      setup_source(0, 100.0);
      setup_tracker(0);
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), 300);
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 96);
      env.line_wr(0, env.regs.line_irq_enable, 0);
      env.write_teq(0, 1, env.teq_taps[0], env.teq_shift[0]);
      env.enable_line(0, env.regs.ctrl_track);
      wait_until("first_lock", 5, 1, 104);

      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 4 | (6 << 8));
      env.line_wr(0, reg_of("GMB_TRK_LOCK"), 3 | (2 << 8));
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 1);
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 256);
      write_pilots(0, 1);
      wait_until("pilot1_alone", 5, 1, 60);
      env.line_wr(0, reg_of("GMB_TRK_MIX"), 0);
      write_pilots(1, 0);
      wait_until("pilot0_alone", 5, 1, 60);
      write_pilots(0, 0);
      env.wait_fft_symbols(0, 4);
      write_pilots(1, 1);
      wait_until("pilots_back", 5, 1, 60);

      env.held_write(0, reg_of("GMB_TRK_PILOT1"), (size / 2 - 1) | enable, 0, "PILOT1", 2000);
      env.wait_fft_symbols(0, 8);
      write_pilots(1, 1);

      env.line_wr(0, reg_of("GMB_TRK_GEAR"), 16 | (32 << 8));
      env.line_wr(0, reg_of("GMB_TRK_CAPTURE"), 5);
      env.line_wr(0, reg_of("GMB_TRK_LOCK"), 8 | (4 << 8));
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable);
      env.wait_fft_symbols(0, 3);
      env.line_wr(0, reg_of("GMB_TRK_VCXO_START"), -200 & 16'hFFFF);
      env.held_write(0, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track);
      wait_until("track_again", 5, 1, 104);
      snapshot();
    endtask
  endclass

  function automatic gmb_tb_test make_track_test(string name, gmb_tb_env env);
    gmb_test_track track;
    gmb_test_track_lines track_lines;
    gmb_test_track_full track_full;
    gmb_test_track_expiry track_expiry;
    gmb_test_track_drops track_drops;
    gmb_test_track_gears track_gears;
    gmb_test_track_limits track_limits;
    gmb_test_track_arm track_arm;
    gmb_test_track_top_tone track_top_tone;
    gmb_test_track_pilot_off track_pilot_off;
    gmb_test_track_empty_tone track_empty_tone;
    case (name)
      "track_empty_tone": begin
        track_empty_tone = new(env);
        return track_empty_tone;
      end
      "track_arm": begin
        track_arm = new(env);
        return track_arm;
      end
      "track_top_tone", "track_top_tone_n16k", "track_top_tone_n8k": begin
        track_top_tone = new(env);
        return track_top_tone;
      end
      "track_pilot_off": begin
        track_pilot_off = new(env);
        return track_pilot_off;
      end
      "track": begin
        track = new(env);
        return track;
      end
      "track_lines": begin
        track_lines = new(env);
        return track_lines;
      end
      "track_expiry": begin
        track_expiry = new(env);
        return track_expiry;
      end
      "track_limits": begin
        track_limits = new(env);
        return track_limits;
      end
      "track_gears": begin
        track_gears = new(env);
        return track_gears;
      end
      "track_drops": begin
        track_drops = new(env);
        return track_drops;
      end
      "track_n16k_ce0", "track_n16k_ce1280", "track_n8k", "track_n512", "track_n16k_worst": begin
        track_full = new(env);
        return track_full;
      end
      default: return null;
    endcase
  endfunction

endpackage
