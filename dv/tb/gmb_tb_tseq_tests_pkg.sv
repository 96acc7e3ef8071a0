// Top-level tests of the training sequencer

package gmb_tb_tseq_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;
  import gmb_tb_slv_tests_pkg::*;

  import "DPI-C" function void gmb_train_line_held(input int line);
  import "DPI-C" function real gmb_vcxo_ppm(input int line);

  localparam real ClockMhz = 388.608;
  localparam int SequenceIterations = 24;
  localparam int SequenceProductShift = 6;
  localparam int SequenceDelay0 = 3;

  // Job size of one sequencer run
  typedef struct {
    int log2n;
    int taps;
    int window;
    int delays;
    int periods_log2;
  } gmb_tseq_size_t;

  virtual class gmb_tseq_test extends gmb_slv_test;
    function new(gmb_tb_env env);
      super.new(env);
    endfunction

    function gmb_tseq_size_t small_size();
      gmb_tseq_size_t size;
      size.log2n = 9;
      size.taps = 8;
      size.window = 16;
      size.delays = 4;
      size.periods_log2 = 1;
      return size;
    endfunction

    // Correlator and job registers for one size, normalized for its averaging length
    task sequence_setup(int line, gmb_tseq_size_t size);
      int cfg0 = size.taps | (size.window << hdr("SLV_CFG0_WINDOW_SHIFT")) |
          (size.delays << hdr("SLV_CFG0_DELAYS_SHIFT"));
      expect_accepted(line, hdr("COR_CFG0"), cfg0, "COR_CFG0");
      expect_accepted(line, hdr("COR_CFG1"),
                      SequenceDelay0 | (size.periods_log2 << hdr("COR_CFG1_PERIODS_LOG2_SHIFT")) |
                          (SequenceProductShift << hdr("COR_CFG1_SHIFT_SHIFT")), "COR_CFG1");
      expect_accepted(line, hdr("SLV_CFG0"), cfg0, "SLV_CFG0");
      expect_accepted(line, hdr("SLV_CFG1"),
                      SequenceDelay0 | (SequenceIterations << hdr("SLV_CFG1_ITERATIONS_SHIFT")),
                      "SLV_CFG1");
      expect_accepted(line, hdr("SLV_EXP0"),
                      (size.periods_log2 + size.log2n) |
                          (size.log2n << hdr("SLV_EXP0_RXX_EXP_SHIFT")), "SLV_EXP0");
    endtask

    task read_sequence(int line, output int value);
      env.line_rd(line, hdr("TSEQ_STATUS"), value);
    endtask

    // Poll the sequencer until its step reaches at least the given one or it ends
    task wait_step(int line, int step, string what, int limit = 3_000_000);
      int value;
      longint start = env.state.cycle;
      forever begin
        read_sequence(line, value);
        if (field(value, "TSEQ_STATUS_STEP") >= step || !(value & hdr("TSEQ_STATUS_BUSY_MASK")))
          return;
        if (env.state.cycle - start > limit) begin
          gmb_tb_log::error($sformatf("line %0d: %s not reached within %0d cycles", line, what,
                                      limit));
          return;
        end
        env.cycles(20);
      end
    endtask

    // Solve with the line held, so the period of the switch is known, then the switch itself
    task solve_and_switch(int line, string what);
      int status;
      int value;
      longint cycles;
      wait_step(line, hdr("TSEQ_STEP_SOLVE"), {what, ": SOLVE"});
      env.hold_line(line, 0);
      wait_job(line, what, status, cycles);
      expect_field({what, ": RESULT"}, field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
      read_results(line);
      read_banks(line);
      env.afe.start(line, 0);
      wait_bits(env.regs.line_addr(line, hdr("TSEQ_STATUS")), hdr("TSEQ_STATUS_BUSY_MASK"), 0,
                {what, ": end of the sequence"});
      read_sequence(line, value);
      expect_field({what, ": DONE"}, field(value, "TSEQ_STATUS_DONE"), 1);
      expect_field({what, ": FAILED"}, field(value, "TSEQ_STATUS_FAILED"), 0);
    endtask

    function int start_word(int first, int last);
      return hdr("TSEQ_CMD_START_MASK") | (first << hdr("TSEQ_CMD_FIRST_SHIFT")) |
          (last << hdr("TSEQ_CMD_LAST_SHIFT"));
    endfunction

    function int data_word(int line_log2n, int line_ce, bit swap, bit adapt);
      return line_log2n | (line_ce << hdr("TSEQ_DATA_CE_SHIFT")) |
          (swap ? hdr("TSEQ_DATA_SWAP_MASK") : 0) | (adapt ? hdr("TSEQ_DATA_ADAPT_MASK") : 0);
    endfunction

    // Start with the line held, so the period of whatever the first step requests is known
    task start_steps(int line, int first, int last, bit refused = 0, string what = "sequence start");
      env.held_write(line, hdr("TSEQ_CMD"), start_word(first, last), refused, what);
    endtask

    task wait_end(int line, string what, int limit = 3_000_000);
      wait_bits(env.regs.line_addr(line, hdr("TSEQ_STATUS")), hdr("TSEQ_STATUS_BUSY_MASK"), 0,
                {what, ": end of the sequence"}, limit);
    endtask

    // A quiescent point, where the model knows every sequencer field, then the line runs on
    task settle(int line);
      env.drain();
      read_status_all(line);
      env.afe.start(line, 0);
    endtask

    task read_status_all(int line);
      int value;
      read_sequence(line, value);
      env.line_rd(line, hdr("TSEQ_IRQ_STATUS"), value);
      env.line_rd(line, env.regs.line_irq_status, value);
      env.line_rd(line, env.regs.status, value);
      env.line_rd(line, env.regs.ctrl, value);
      env.line_rd(line, env.regs.frame, value);
    endtask

    task expect_sequence(int line, int busy, int done, int failed, int step, string what);
      int value;
      read_sequence(line, value);
      expect_field({what, ": BUSY"}, field(value, "TSEQ_STATUS_BUSY"), busy);
      expect_field({what, ": DONE"}, field(value, "TSEQ_STATUS_DONE"), done);
      expect_field({what, ": FAILED"}, field(value, "TSEQ_STATUS_FAILED"), failed);
      expect_field({what, ": STEP"}, field(value, "TSEQ_STATUS_STEP"), step);
    endtask

    // Step interrupts as the specification lists them, then cleared
    task expect_step_irqs(int line, int wanted, string what);
      int value;
      env.line_rd(line, hdr("TSEQ_IRQ_STATUS"), value);
      expect_field({what, ": TSEQ_IRQ_STATUS"}, value, wanted);
      env.line_wr(line, hdr("TSEQ_IRQ_STATUS"), hdr("TSEQ_IRQ_ALL_MASK"));
      env.line_wr(line, env.regs.line_irq_status, -1);
    endtask

    function int steps_done(int first, int last);
      int bits = 0;
      for (int step = first; step <= last; step++) bits |= 1 << (step - 1);
      return bits;
    endfunction

    function int step_failed(int step);
      return 1 << (step + 7);
    endfunction

    // Training line ready for every step: pass-through bank, job and FEQ training registers, and
    // a second loading bank for data mode
    task full_setup(int line, int data_ce, bit swap, bit adapt);
      gmb_tseq_size_t size = small_size();
      int half = 1 << (size.log2n - 1);
      training_line(line, size.log2n, 0, 2, 40.0);
      sequence_setup(line, size);
      write_training(line, 2, 0);
      for (int tone = 0; tone < half; tone++)
        env.bits[line][1][tone] = (tone >= 1 && tone <= half - 2) ? 2 : 0;
      env.write_loading(line, 1, size.log2n);
      expect_accepted(line, env.regs.feq_adapt, 3, "FEQ_ADAPT");
      expect_accepted(line, hdr("TSEQ_DATA"), data_word(size.log2n, data_ce, swap, adapt),
                      "TSEQ_DATA");
    endtask

    // Pilots at N/8 and N/4 with the tracker document's gains for this frame
    task track_setup(int line, int line_log2n, int line_ce);
      int size = 1 << line_log2n;
      real drift = 1e-8 * real'(size + line_ce);
      env.line_wr(line, hdr("TRK_PILOT0"), (size / 8) | hdr("TRK_PILOT_ENABLE_MASK"));
      env.line_wr(line, hdr("TRK_PILOT1"), (size / 4) | hdr("TRK_PILOT_ENABLE_MASK"));
      env.line_wr(line, hdr("TRK_KA"), int'(128.0 / 2.0 / drift + 0.5));
      env.line_wr(line, hdr("TRK_KP_WIDE"), int'(256.0 / 4.0 / drift + 0.5));
      env.line_wr(line, hdr("TRK_KI_WIDE"), int'(4096.0 / 64.0 / drift + 0.5));
      env.line_wr(line, hdr("TRK_KP_NARROW"), int'(256.0 / 8.0 / drift + 0.5));
      env.line_wr(line, hdr("TRK_KI_NARROW"), int'(4096.0 / 256.0 / drift + 0.5));
    endtask
  endclass

  // Every line of the line card trained at once from power-up through the solver's job queue,
  // then its FEQ and data mode. The figures run from the release of reset to the last line's
  // bank switch and to the last line's data mode.
  class gmb_test_bringup extends gmb_tseq_test;
    localparam int DataCe = 64;
    gmb_tseq_size_t size;

    function new(gmb_tb_env env);
      super.new(env);
      size = small_size();
      void'($value$plusargs("BRINGUP_LOG2N=%d", size.log2n));
      void'($value$plusargs("BRINGUP_TAPS=%d", size.taps));
      void'($value$plusargs("BRINGUP_WINDOW=%d", size.window));
      void'($value$plusargs("BRINGUP_DELAYS=%d", size.delays));
      void'($value$plusargs("BRINGUP_PERIODS_LOG2=%d", size.periods_log2));
      min_checks = 4 * (2 * 32 + 10) + 4 * (1 << size.log2n);
    endfunction

    function string figure(longint cycles);
      return $sformatf("cycles=%0d ms=%0.3f", cycles, real'(cycles) / (ClockMhz * 1000.0));
    endfunction

    task body();
      int lines = env.build.num_lines;
      int half = 1 << (size.log2n - 1);
      int stage[4];
      int value;
      int status;
      int in_flight;
      int most_in_flight = 0;
      int finished = 0;
      longint switched[4];
      longint data_mode[4];
      longint last_switched = 0;
      longint last_data_mode = 0;
      longint released = env.state.release_cycle;

      if (!env.build.line_card) begin
        gmb_tb_log::error("bringup needs the line card");
        return;
      end
      gmb_tb_log::note($sformatf("N = %0d, %0d taps, window %0d, %0d delays, 2^%0d periods a pass",
                                 1 << size.log2n, size.taps, size.window, size.delays,
                                 size.periods_log2));

      // Firmware's part: training symbol, pass-through bank, job and FEQ registers, data loading
      for (int line = 0; line < lines; line++) begin
        training_line(line, size.log2n, 0, line + 1, 40.0);
        sequence_setup(line, size);
        write_training(line, 2, 0);
        for (int tone = 0; tone < half; tone++)
          env.bits[line][1][tone] = (tone >= 1 && tone <= half - 2) ? 2 : 0;
        env.write_loading(line, 1, size.log2n);
        env.line_wr(line, env.regs.feq_adapt, 3);
        env.line_wr(line, hdr("TSEQ_DATA"), data_word(size.log2n, DataCe, 1, 1));
        env.line_wr(line, env.regs.line_irq_enable,
                    hdr("LINE_IRQ_TSEQ_DONE_MASK") | hdr("LINE_IRQ_TSEQ_FAILED_MASK"));
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      for (int line = 0; line < lines; line++) begin
        expect_accepted(line, hdr("TSEQ_CMD"), start_word(1, 7), "sequence start");
        stage[line] = 0;
      end

      // 0 correlating, 1 held while its job waits or runs, 2 switching, 3 averaging,
      // 4 held for the reference symbol, 5 data mode, 6 done
      while (finished < lines) begin
        in_flight = 0;
        for (int line = 0; line < lines; line++) begin
          int step;
          bit busy;
          if (stage[line] != 1 && stage[line] != 6) begin
            read_sequence(line, value);
            step = field(value, "TSEQ_STATUS_STEP");
            busy = field(value, "TSEQ_STATUS_BUSY");
          end
          case (stage[line])
            0: begin
              if (step >= hdr("TSEQ_STEP_SOLVE") || !busy) begin
                env.hold_line(line, 0);
                stage[line] = 1;
              end
            end
            1: begin
              env.line_rd(line, hdr("SLV_STATUS"), status);
              if (status & hdr("SLV_STATUS_BUSY_MASK")) in_flight++;
              else begin
                expect_field($sformatf("line %0d RESULT", line),
                             field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
                read_results(line);
                read_banks(line);
                env.afe.start(line, 0);
                stage[line] = 2;
              end
            end
            2: begin
              if (step >= hdr("TSEQ_STEP_AVERAGE") || !busy) begin
                switched[line] = env.state.cycle;
                if (switched[line] > last_switched) last_switched = switched[line];
                stage[line] = 3;
              end
            end
            3: begin
              if (step >= hdr("TSEQ_STEP_REFERENCE") || !busy) begin
                env.hold_line(line, 0);
                stage[line] = 4;
              end
            end
            4: begin
              if (step >= hdr("TSEQ_STEP_DATA") || !busy) begin
                gmb_train_line_held(line);
                gmb_trn_data(line, 1);
                env.afe.start(line, 0);
                stage[line] = 5;
              end
            end
            5: begin
              if (!busy) begin
                data_mode[line] = env.state.cycle;
                if (data_mode[line] > last_data_mode) last_data_mode = data_mode[line];
                expect_field($sformatf("line %0d DONE", line), field(value, "TSEQ_STATUS_DONE"),
                             1);
                expect_field($sformatf("line %0d FAILED", line),
                             field(value, "TSEQ_STATUS_FAILED"), 0);
                stage[line] = 6;
                finished++;
              end
            end
            default: ;
          endcase
        end
        if (in_flight > most_in_flight) most_in_flight = in_flight;
        if (env.state.cycle - released > 400_000_000) begin
          gmb_tb_log::error("the lines did not finish training");
          return;
        end
        env.cycles(100);
      end

      for (int line = 0; line < lines; line++)
        gmb_tb_log::note($sformatf(
                         "line %0d: bank switched at cycle %0d, data mode at cycle %0d after reset",
                         line,
                         switched[line] - released,
                         data_mode[line] - released
                         ));
      if (most_in_flight < 2) gmb_tb_log::error("the job queue never held two jobs");
      $display("GMB-BRINGUP N=%0d taps=%0d window=%0d delays=%0d TEQ trained %s", 1 << size.log2n,
               size.taps, size.window, size.delays, figure(last_switched - released));
      $display("GMB-BRINGUP N=%0d taps=%0d window=%0d delays=%0d data mode %s", 1 << size.log2n,
               size.taps, size.window, size.delays, figure(last_data_mode - released));

      // Data through every new bank, frame and loading, then the lines read back
      for (int line = 0; line < lines; line++) env.wait_dmp_symbols(line, 3);
      env.drain();
      for (int line = 0; line < lines; line++) begin
        env.line_rd(line, env.regs.line_irq_status, value);
        env.line_rd(line, hdr("TSEQ_IRQ_STATUS"), value);
        read_sequence(line, value);
        read_results(line);
        read_banks(line);
        read_coefficients(line, size.log2n);
        read_status_all(line);
      end
      env.check_irq_pin();
    endtask
  endclass

  // Lock step with tracking on, a loss of lock in CORRELATE from the tracker itself, then a
  // second run that turns tracking on in CORRELATE and writes a pilot while unlocked
  class gmb_test_tseq_lock extends gmb_tseq_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 2000;
    endfunction

    task body();
      int line = env.build.line_card ? 1 : 0;
      gmb_tseq_size_t size = small_size();
      int value;
      int pilot1 = (1 << (size.log2n - 2)) | hdr("TRK_PILOT_ENABLE_MASK");

      training_line(line, size.log2n, 0, 2, 40.0);
      sequence_setup(line, size);
      track_setup(line, size.log2n, 0);
      env.line_wr(line, env.regs.line_irq_enable,
                  hdr("LINE_IRQ_LOCK_MASK") | hdr("LINE_IRQ_LOCK_LOST_MASK"));
      bystanders(line);
      env.enable_line(line, env.regs.ctrl_track);

      // LOCK holds until the tracker declares lock
      env.wait_fft_symbols(line, 2);
      env.held_write(line, hdr("TSEQ_CMD"), 1, 0, "sequence start while unlocked");
      read_sequence(line, value);
      expect_field("step before lock", field(value, "TSEQ_STATUS_STEP"), hdr("TSEQ_STEP_LOCK"));
      expect_refused(line, hdr("COR_CMD"), 1, "correlator start in LOCK");
      wait_step(line, hdr("TSEQ_STEP_CORRELATE"), "CORRELATE after lock");
      env.line_rd(line, env.regs.line_irq_status, value);
      gmb_tb_cover::hit("tseq_lock_waited");

      // Loss of lock from the tracker: any timing error now counts against LOSS_THRESH
      env.line_wr(line, hdr("TRK_LOSS_THRESH"), 0);
      wait_bits(env.regs.line_addr(line, hdr("TSEQ_STATUS")), hdr("TSEQ_STATUS_RESTARTS_MASK"),
                1 << hdr("TSEQ_STATUS_RESTARTS_SHIFT"), "RESTARTS after the loss of lock");
      env.line_wr(line, hdr("TRK_LOSS_THRESH"), 1 << 19);
      gmb_tb_cover::hit("tseq_restart_on_lock_lost");
      solve_and_switch(line, "tracked sequence");
      env.wait_fft_symbols(line, 2);
      env.drain();
      read_sequence(line, value);
      expect_field("RESTARTS after one loss of lock", field(value, "TSEQ_STATUS_RESTARTS"), 1);
      env.line_rd(line, env.regs.line_irq_status, value);
      env.line_wr(line, env.regs.line_irq_status, -1);

      // Second run: TRACK clear ends LOCK at once, setting it in CORRELATE restarts the job,
      // and a pilot write while the line is still unlocked does not
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable, 0, "tracking off");
      env.afe.start(line, 0);
      env.wait_fft_symbols(line, 1);
      env.held_write(line, hdr("TSEQ_CMD"), 1, 0, "sequence start without tracking");
      env.wait_fft_symbols(line, 2);
      read_sequence(line, value);
      expect_field("step without tracking", field(value, "TSEQ_STATUS_STEP"),
                   hdr("TSEQ_STEP_CORRELATE"));
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable | env.regs.ctrl_track, 0,
                     "tracking on in CORRELATE");
      env.wait_fft_symbols(line, 1);
      env.held_write(line, hdr("TRK_PILOT1"), pilot1, 0, "pilot write while unlocked");
      gmb_tb_cover::hit("tseq_restart_on_track");
      solve_and_switch(line, "sequence with tracking turned on");
      env.wait_fft_symbols(line, 2);
      env.drain();
      read_sequence(line, value);
      expect_field("RESTARTS after TRACK was set", field(value, "TSEQ_STATUS_RESTARTS"), 1);
      env.line_rd(line, env.regs.line_irq_status, value);
      env.line_rd(line, env.regs.cor_status, value);
    endtask
  endclass

  // Whole sequence on one line with tracking on: TEQ training, switch with the offset, FEQ
  // average, reference symbol and data mode with a new CE, the other loading bank and LMS
  class gmb_test_tseq_full extends gmb_tseq_test;
    bit  data_swap;
    real line_ppm;
    bit  drifting;

    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 20 * 256;
      data_swap = 1;
      line_ppm = 0.0;
      drifting = 0;
    endfunction

    // Samples of a far end whose clock is off by line_ppm, with pilots at N/8 and N/4. The
    // training source has no clock of its own, so the tracking source replaces it once the
    // reference symbol has been loaded from the training source.
    task drifting_source(int line);
      int line_log2n = small_size().log2n;
      int size = 1 << line_log2n;
      gmb_vcxo_config(line, line_ppm);
      gmb_trs_config(line, line_log2n, 0, 2, size / 8, size / 4, 30.0, env.seed * 13 + line);
      env.afe.track_source[line] = 1;
      env.afe.update_period(line);
    endtask

    task body();
      int line = env.build.line_card ? 2 : 0;
      int value;
      int status;
      longint cycles;
      longint start;

      full_setup(line, 16, data_swap, 1);
      track_setup(line, 9, 0);
      if (drifting) drifting_source(line);
      env.line_wr(line, env.regs.line_irq_enable,
                  hdr("LINE_IRQ_TSEQ_DONE_MASK") | hdr("LINE_IRQ_TSEQ_FAILED_MASK"));
      env.line_wr(line, hdr("TSEQ_IRQ_ENABLE"), hdr("TSEQ_IRQ_ALL_MASK"));
      env.enable_line(line, env.regs.ctrl_track);
      env.wait_fft_symbols(line, 1);
      start = env.state.cycle;
      start_steps(line, hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_DATA"));
      expect_refused(line, env.regs.frame, 9 | (64 << env.regs.frame_ce_shift),
                     "FRAME while the sequence owns the frame");
      expect_refused(line, env.regs.load_swap, 100, "LOAD_SWAP while the sequence runs");
      expect_refused(line, env.regs.feq_train, 2, "FEQ_TRAIN while the sequence runs");
      expect_refused(line, env.regs.cmd, env.regs.cmd_ref_send, "REF_SEND while the sequence runs");
      expect_refused(line, hdr("TSEQ_DATA"), data_word(9, 32, 1, 1), "TSEQ_DATA while running");

      // Lock, correlation, then the job with the line held
      wait_step(line, hdr("TSEQ_STEP_CORRELATE"), "CORRELATE after lock");
      gmb_tb_log::note($sformatf("line %0d locked %0d cycles after the start", line,
                                 env.state.cycle - start));
      wait_step(line, hdr("TSEQ_STEP_SOLVE"), "SOLVE");
      if (drifting) begin
        gmb_tb_log::note($sformatf("line %0d: far end at %0.1f ppm, %0.2f ppm left after lock",
                                   line, line_ppm, gmb_vcxo_ppm(line)));
        // The loop is still settling here, so we only ask that it pulled the VCXO toward the far
        // end. Its phase accuracy after lock is judged by the tracking tests.
        expect_field("clock pulled in after lock", gmb_vcxo_ppm(line) ** 2 < (line_ppm / 2) ** 2, 1);
      end
      env.hold_line(line, 0);
      wait_job(line, "sequencer job", status, cycles);
      expect_field("RESULT", field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
      read_results(line);
      read_banks(line);
      env.afe.start(line, 0);

      // Average over the new epoch, then hold every line until the reference symbol has set the
      // coefficients and DATA has written the frame
      wait_step(line, hdr("TSEQ_STEP_REFERENCE"), "REFERENCE");
      env.drain();
      expect_sequence(line, 1, 0, 0, hdr("TSEQ_STEP_DATA"), "before the frame change");
      expect_step_irqs(line, steps_done(1, 6), "before the frame change");
      env.line_rd(line, env.regs.status, value);
      expect_field("FRAME_PENDING in DATA", (value & env.regs.status_frame_pending) != 0, 1);
      env.line_rd(line, env.regs.feq_train, value);
      env.line_rd(line, env.regs.feq_train_status, value);
      read_coefficients(line, 9);
      read_banks(line);

      // Data mode: the new frame, the swap at its first symbol, then adaptation
      gmb_trn_data(line, 1);
      env.afe.start(line, 0);
      wait_end(line, "data mode");
      env.wait_dmp_symbols(line, 8);
      env.drain();
      gmb_tb_log::note($sformatf("sequence took %0d cycles", env.state.cycle - start));
      expect_sequence(line, 0, 1, 0, hdr("TSEQ_STEP_DATA"), "after data mode");
      env.global_rd(env.regs.irq_lines, value);
      expect_step_irqs(line, steps_done(7, 7), "after data mode");
      env.line_wr(line, hdr("TSEQ_IRQ_ENABLE"), 0);
      read_status_all(line);
      env.line_rd(line, env.regs.load_swap, value);
      env.line_rd(line, env.regs.seq, value);
      env.line_rd(line, env.regs.ctrl, value);
      expect_field("CTRL.ADAPT after data mode", (value & env.regs.ctrl_adapt) != 0, 1);
      read_coefficients(line, 9);
      gmb_tb_cover::hit("tseq_full_sequence");
    endtask
  endclass

  // Whole sequence with the far end at +100 ppm on seed 1 and -100 ppm on seed 2, the sign taken
  // from bit 1 of the testbench seed as in the tracking tests
  class gmb_test_tseq_ppm extends gmb_test_tseq_full;
    function new(gmb_tb_env env);
      super.new(env);
      drifting = 1;
      line_ppm = ((env.seed >>> 1) & 1) ? 100.0 : -100.0;
    endfunction
  endclass

  // DATA with ADAPT and without SWAP, which ends the step at the frame change and sets CTRL.ADAPT
  class gmb_test_tseq_adapt extends gmb_test_tseq_full;
    function new(gmb_tb_env env);
      super.new(env);
      data_swap = 0;
    endfunction
  endclass

  // A lock that the tracker declares with a symbol from before a soft reset, arriving after it
  // (DR-20). The first lock measures how long the block's lock interrupt trails the model's lock.
  // At the second lock the soft reset goes in at once, ahead of the block's lock pulse, and a
  // LOCK step started after it must wait for the third lock.
  class gmb_test_tseq_stale_lock extends gmb_tseq_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 2000;
    endfunction

    function int model_locks(int line);
      int updates;
      int requests;
      int locks;
      int losses;
      gmb_track_counts(line, updates, requests, locks, losses);
      return locks;
    endfunction

    task wait_model_lock(int line, string what);
      int locks = model_locks(line);
      longint start = env.state.cycle;
      while (model_locks(line) == locks) begin
        if (env.state.cycle - start > 3_000_000) begin
          gmb_tb_log::error($sformatf("line %0d: %s not declared by the model", line, what));
          return;
        end
        @(negedge env.vif.clk);
      end
    endtask

    task body();
      int line = env.build.line_card ? 1 : 0;
      gmb_tseq_size_t size = small_size();
      longint model_cycle;
      longint pulse_lag;
      longint reset_lag;

      training_line(line, size.log2n, 0, 2, 40.0);
      sequence_setup(line, size);
      track_setup(line, size.log2n, 0);
      env.line_wr(line, env.regs.line_irq_enable, hdr("LINE_IRQ_LOCK_MASK"));
      env.enable_line(line, env.regs.ctrl_track);

      // First lock, and the lag of the block's interrupt behind the model
      wait_model_lock(line, "first lock");
      model_cycle = env.state.cycle;
      while (env.vif.irq !== 1'b1) begin
        if (env.state.cycle - model_cycle > 100_000) begin
          gmb_tb_log::error("no lock interrupt after the model's first lock");
          break;
        end
        @(negedge env.vif.clk);
      end
      pulse_lag = env.state.cycle - model_cycle;
      gmb_tb_log::note($sformatf("line %0d: lock interrupt %0d cycles after the model's lock", line,
                                 pulse_lag));
      env.line_wr(line, env.regs.line_irq_enable, 0);
      env.line_wr(line, env.regs.line_irq_status, -1);
      env.command(line, env.regs.cmd_soft_reset, 0, "soft reset after the first lock");

      // Second lock: the soft reset goes in before the block's pulse
      wait_model_lock(line, "second lock");
      model_cycle = env.state.cycle;
      env.command(line, env.regs.cmd_soft_reset, 0, "soft reset at the second lock");
      reset_lag = env.state.cycle - model_cycle;
      gmb_tb_log::note($sformatf("line %0d: soft reset written %0d cycles after the model's lock",
                                 line, reset_lag));
      expect_field("soft reset ahead of the stale lock", reset_lag < pulse_lag, 1);
      start_steps(line, hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_LOCK"), 0, "LOCK after the reset");
      env.cycles(int'(pulse_lag) + 1000);
      expect_sequence(line, 1, 0, 0, hdr("TSEQ_STEP_LOCK"), "after the stale lock");

      // The loop locks again from the new generation and ends the step
      wait_end(line, "LOCK");
      expect_sequence(line, 0, 1, 0, hdr("TSEQ_STEP_LOCK"), "after the third lock");
      env.wait_fft_symbols(line, 2);
      env.drain();
      read_status_all(line);
    endtask
  endclass

  // Each step alone, FIRST = LAST, with the refusals of the ranges
  class gmb_test_tseq_steps extends gmb_tseq_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 3000;
    endfunction

    task one_step(int line, int step, string what);
      env.afe.start(line, 0);
      start_steps(line, step, step, 0, what);
      wait_end(line, what);
      env.drain();
      expect_sequence(line, 0, 1, 0, step, what);
      expect_step_irqs(line, steps_done(step, step), what);
      read_status_all(line);
    endtask

    task body();
      int line = env.build.line_card ? 3 : 0;
      int status;
      int value;
      bit slverr;
      longint cycles;

      // Reset values and field masks of the sequencer's own registers
      env.line_rd(line, hdr("TSEQ_DATA"), value);
      env.line_rd(line, hdr("TSEQ_IRQ_STATUS"), value);
      env.line_rd(line, hdr("TSEQ_IRQ_ENABLE"), value);
      expect_accepted(line, hdr("TSEQ_IRQ_ENABLE"), -1, "TSEQ_IRQ_ENABLE all ones");
      env.line_rd(line, hdr("TSEQ_IRQ_ENABLE"), value);
      expect_field("TSEQ_IRQ_ENABLE fields", value, hdr("TSEQ_IRQ_ALL_MASK"));
      expect_accepted(line, hdr("TSEQ_IRQ_ENABLE"), 0, "TSEQ_IRQ_ENABLE");
      expect_accepted(line, hdr("TSEQ_DATA"),
                      (-1 & ~hdr("TSEQ_DATA_LOG2N_MASK") & ~hdr("TSEQ_DATA_CE_MASK")) | 9,
                      "TSEQ_DATA with reserved bits set");
      env.line_rd(line, hdr("TSEQ_DATA"), value);

      full_setup(line, 64, 1, 0);
      env.line_wr(line, env.regs.line_irq_enable, hdr("LINE_IRQ_TSEQ_DONE_MASK"));
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);

      // Ranges the start refuses
      start_steps(line, hdr("TSEQ_STEP_SOLVE"), hdr("TSEQ_STEP_CORRELATE"), 1, "FIRST after LAST");
      start_steps(line, hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_REFERENCE"), 1,
                  "REFERENCE alone without an average");
      expect_accepted(line, hdr("TSEQ_DATA"), data_word(9, 0, 1, 0), "TSEQ_DATA equal to FRAME");
      start_steps(line, hdr("TSEQ_STEP_DATA"), hdr("TSEQ_STEP_DATA"), 1,
                  "DATA with no frame change");
      expect_accepted(line, hdr("TSEQ_DATA"), data_word(9, 64, 1, 0), "TSEQ_DATA");
      expect_refused(line, hdr("TSEQ_DATA"), data_word(8, 64, 1, 0), "TSEQ_DATA with LOG2N of 8");
      expect_refused(line, hdr("TSEQ_DATA"), data_word(9, 1281, 1, 0), "TSEQ_DATA with CE 1,281");
      env.held_write(line, hdr("TSEQ_CMD"), start_word(1, 7) & ~hdr("TSEQ_CMD_START_MASK"), 0,
                     "TSEQ_CMD without START");
      env.hold_line(line);
      env.apb.transfer(1, env.regs.line_addr(line, hdr("TSEQ_CMD")), start_word(1, 1), 4'b0001,
                       value, slverr);
      if (!slverr) gmb_tb_log::error("TSEQ_CMD with PSTRB 0001 accepted");
      env.apb.transfer(1, env.regs.line_addr(line, hdr("SLV_CMD")), 1, 4'b0001, value, slverr);
      if (!slverr) gmb_tb_log::error("SLV_CMD with PSTRB 0001 accepted");
      env.afe.start(line, 0);
      read_sequence(line, value);
      expect_field("BUSY after a write without START", field(value, "TSEQ_STATUS_BUSY"), 0);

      one_step(line, hdr("TSEQ_STEP_LOCK"), "LOCK alone");
      one_step(line, hdr("TSEQ_STEP_CORRELATE"), "CORRELATE alone");
      for (int entry = 0; entry < 12; entry++) begin
        env.line_rd(line, hdr("COR_TABLE") + 8 * entry, value);
        env.line_rd(line, hdr("COR_TABLE") + 8 * entry + 4, value);
      end
      env.afe.start(line, 0);

      // SOLVE alone: its taps wait in the inactive bank
      start_steps(line, hdr("TSEQ_STEP_SOLVE"), hdr("TSEQ_STEP_SOLVE"), 0, "SOLVE alone");
      wait_job(line, "SOLVE alone", status, cycles);
      expect_field("RESULT of SOLVE alone", field(status, "SLV_STATUS_RESULT"),
                   hdr("SLV_RESULT_OK"));
      read_results(line);
      read_banks(line);
      wait_end(line, "SOLVE alone");
      env.drain();
      expect_sequence(line, 0, 1, 0, hdr("TSEQ_STEP_SOLVE"), "SOLVE alone");
      expect_step_irqs(line, steps_done(3, 3), "SOLVE alone");

      one_step(line, hdr("TSEQ_STEP_SWITCH"), "SWITCH alone");
      one_step(line, hdr("TSEQ_STEP_AVERAGE"), "AVERAGE alone");
      env.line_rd(line, env.regs.feq_train, value);
      one_step(line, hdr("TSEQ_STEP_REFERENCE"), "REFERENCE alone");
      read_coefficients(line, 9);
      gmb_trn_data(line, 1);
      one_step(line, hdr("TSEQ_STEP_DATA"), "DATA alone");
      env.line_rd(line, env.regs.load_swap, value);

      // Without SWAP, DATA ends when the frame applies
      expect_accepted(line, hdr("TSEQ_DATA"), data_word(9, 16, 0, 0), "TSEQ_DATA without SWAP");
      one_step(line, hdr("TSEQ_STEP_DATA"), "DATA alone without SWAP");
      env.afe.start(line, 0);
      env.wait_dmp_symbols(line, 3);
      gmb_tb_cover::hit("tseq_each_step_alone");
    endtask
  endclass

  // A failed SOLVE on a silent line, then a disable in AVERAGE
  class gmb_test_tseq_fail extends gmb_tseq_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 1000;
    endfunction

    task body();
      int line = env.build.line_card ? 1 : 0;
      int period = 512 / env.build.samples_per_beat;
      int value;
      longint first_beat;
      longint to_start;
      longint target;

      // Silent line: the job ends in COND and SOLVE fails
      full_setup(line, 16, 1, 1);
      gmb_trn_constant(line, 9, 0);
      env.line_wr(line, env.regs.line_irq_enable, hdr("LINE_IRQ_TSEQ_FAILED_MASK"));
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);
      start_steps(line, hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_DATA"));
      wait_end(line, "silent line");
      env.drain();
      expect_sequence(line, 0, 1, 1, hdr("TSEQ_STEP_SOLVE"), "silent line");
      expect_step_irqs(line, steps_done(1, 2) | step_failed(hdr("TSEQ_STEP_SOLVE")),
                       "silent line");
      read_results(line);
      read_status_all(line);
      gmb_tb_cover::hit("tseq_failed_solve");

      // Disable in AVERAGE: the step fails, and the training it started carries on
      env.held_write(line, env.regs.cmd, env.regs.cmd_soft_reset, 0, "soft reset");
      env.held_write(line, env.regs.ctrl, 0, 0, "disable");
      full_setup(line, 16, 1, 1);
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);
      start_steps(line, hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_DATA"));
      wait_step(line, hdr("TSEQ_STEP_SOLVE"), "SOLVE");
      env.hold_line(line, 0);
      wait_step(line, hdr("TSEQ_STEP_SWITCH"), "SWITCH");
      read_results(line);
      env.afe.start(line, 0);
      wait_step(line, hdr("TSEQ_STEP_AVERAGE"), "AVERAGE");
      env.wait_fft_symbols(line, 1);
      env.held_write(line, env.regs.ctrl, 0, 0, "disable in AVERAGE");
      env.drain();
      expect_sequence(line, 0, 1, 1, hdr("TSEQ_STEP_AVERAGE"), "disabled in AVERAGE");
      expect_step_irqs(line, steps_done(1, 4) | step_failed(hdr("TSEQ_STEP_AVERAGE")),
                       "disabled in AVERAGE");
      env.line_rd(line, env.regs.status, value);
      expect_field("TRAIN_BUSY after the failed AVERAGE", (value & env.regs.status_train_busy) != 0,
                   1);
      read_status_all(line);
      gmb_tb_cover::hit("tseq_failed_on_disable");

      // REFERENCE with its symbol lost in the FFT engine: still waiting 15 periods on, failed
      // at the 16th period start after the request
      env.held_write(line, env.regs.cmd, env.regs.cmd_soft_reset, 0, "soft reset");
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable, 0, "enable");
      first_beat = env.mon.afe_beats[line];
      env.afe.start(line, 0);
      expect_step_irqs(line, 0, "before the lost reference");
      start_steps(line, hdr("TSEQ_STEP_AVERAGE"), hdr("TSEQ_STEP_AVERAGE"));
      wait_end(line, "AVERAGE before the lost reference");
      env.drain();
      expect_step_irqs(line, steps_done(5, 5), "AVERAGE before the lost reference");
      env.fft.fault_plan[env.fft.returned] = FaultLostSymbol;
      start_steps(line, hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_DATA"));
      to_start = period - (env.mon.afe_beats[line] - first_beat) % period;
      target = env.mon.afe_beats[line] + to_start + 15 * period - period / 2;
      env.afe.start(line, 0);
      while (env.mon.afe_beats[line] < target) @(negedge env.vif.clk);
      env.drain();
      expect_sequence(line, 1, 0, 0, hdr("TSEQ_STEP_REFERENCE"), "15 periods after the request");
      env.afe.start(line, 0);
      env.wait_fft_symbols(line, 1);
      env.drain();
      expect_sequence(line, 0, 1, 1, hdr("TSEQ_STEP_REFERENCE"), "16 periods after the request");
      env.afe.start(line, 0);
      env.drain();
      expect_sequence(line, 0, 1, 1, hdr("TSEQ_STEP_REFERENCE"), "lost reference");
      expect_step_irqs(line, step_failed(hdr("TSEQ_STEP_REFERENCE")), "lost reference");
      read_status_all(line);
      gmb_tb_cover::hit("tseq_failed_reference_lost");
    endtask
  endclass

  // A soft reset in each step ends the sequence without an event
  class gmb_test_tseq_soft_reset extends gmb_tseq_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 2000;
    endfunction

    task reset_in(int line, int step, string what);
      int value;
      env.held_write(line, env.regs.cmd, env.regs.cmd_soft_reset, 0, {"soft reset in ", what});
      env.drain();
      expect_sequence(line, 0, 0, 0, step, {"soft reset in ", what});
      expect_step_irqs(line, 0, {"soft reset in ", what});
      read_status_all(line);
      env.line_rd(line, env.regs.cor_status, value);
      env.line_rd(line, hdr("SLV_STATUS"), value);
      env.afe.start(line, 0);
    endtask

    task body();
      int line = 0;
      int status;
      int value;
      longint cycles;

      full_setup(line, 16, 1, 1);
      track_setup(line, 9, 0);
      env.enable_line(line, env.regs.ctrl_track);
      env.wait_fft_symbols(line, 1);

      // LOCK: tracking on and not yet locked
      start_steps(line, hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_DATA"));
      read_sequence(line, value);
      expect_field("step while unlocked", field(value, "TSEQ_STATUS_STEP"), hdr("TSEQ_STEP_LOCK"));
      reset_in(line, hdr("TSEQ_STEP_LOCK"), "LOCK");
      env.held_write(line, env.regs.ctrl, env.regs.ctrl_enable, 0, "tracking off");

      // CORRELATE: the job ends without COR_DONE
      start_steps(line, hdr("TSEQ_STEP_CORRELATE"), hdr("TSEQ_STEP_DATA"));
      env.wait_fft_symbols(line, 2);
      reset_in(line, hdr("TSEQ_STEP_CORRELATE"), "CORRELATE");

      // SOLVE, after a correlation of its own: the job ends ABORTED
      one_correlation(line);
      env.hold_line(line);
      env.line_wr(line, hdr("TSEQ_CMD"), start_word(3, 7));
      reset_in(line, hdr("TSEQ_STEP_SOLVE"), "SOLVE");
      env.line_rd(line, hdr("SLV_STATUS"), status);
      expect_field("RESULT after a soft reset in SOLVE", field(status, "SLV_STATUS_RESULT"),
                   hdr("SLV_RESULT_ABORTED"));

      // SWITCH: a switch and offset not yet applied are dropped
      env.hold_line(line);
      env.line_wr(line, hdr("TSEQ_CMD"), start_word(4, 7));
      reset_in(line, hdr("TSEQ_STEP_SWITCH"), "SWITCH");
      env.line_rd(line, env.regs.status, value);
      expect_field("BANK_PENDING after a soft reset in SWITCH",
                   (value & env.regs.status_bank_pending) != 0, 0);

      // AVERAGE: training ends without TRAIN_DONE
      start_steps(line, hdr("TSEQ_STEP_AVERAGE"), hdr("TSEQ_STEP_DATA"));
      env.wait_dmp_symbols(line, 2);
      reset_in(line, hdr("TSEQ_STEP_AVERAGE"), "AVERAGE");

      // REFERENCE: an average of its own first, then the reset with the reference requested
      start_steps(line, hdr("TSEQ_STEP_AVERAGE"), hdr("TSEQ_STEP_AVERAGE"));
      wait_end(line, "AVERAGE before REFERENCE");
      env.drain();
      env.line_rd(line, env.regs.status, value);
      env.line_wr(line, hdr("TSEQ_IRQ_STATUS"), hdr("TSEQ_IRQ_ALL_MASK"));
      env.hold_line(line);
      env.line_wr(line, hdr("TSEQ_CMD"), start_word(6, 7));
      reset_in(line, hdr("TSEQ_STEP_REFERENCE"), "REFERENCE");

      // DATA: the new FRAME stays and applies, nothing is armed and ADAPT stays clear
      env.hold_line(line);
      env.line_wr(line, hdr("TSEQ_CMD"), start_word(7, 7));
      reset_in(line, hdr("TSEQ_STEP_DATA"), "DATA");
      env.wait_fft_symbols(line, 2);
      env.drain();
      env.line_rd(line, env.regs.status, value);
      expect_field("LOAD_ARMED after a soft reset in DATA",
                   (value & env.regs.status_load_armed) != 0, 0);
      expect_line_reg(line, env.regs.ctrl, env.regs.ctrl_enable, "CTRL after a soft reset in DATA");
      read_status_all(line);
      gmb_tb_cover::hit("tseq_soft_reset_each_step");
    endtask

    task one_correlation(int line);
      start_steps(line, hdr("TSEQ_STEP_CORRELATE"), hdr("TSEQ_STEP_CORRELATE"));
      wait_end(line, "correlation before SOLVE");
      env.drain();
      expect_step_irqs(line, steps_done(2, 2), "correlation before SOLVE");
      read_status_all(line);
      env.afe.start(line, 0);
    endtask
  endclass

  function automatic gmb_tb_test make_tseq_test(string name, gmb_tb_env env);
    gmb_test_bringup bringup;
    gmb_test_tseq_lock tseq_lock;
    gmb_test_tseq_full tseq_full;
    gmb_test_tseq_steps tseq_steps;
    gmb_test_tseq_fail tseq_fail;
    gmb_test_tseq_soft_reset tseq_soft_reset;
    gmb_test_tseq_ppm tseq_ppm;
    gmb_test_tseq_adapt tseq_adapt;
    gmb_test_tseq_stale_lock tseq_stale_lock;
    case (name)
      "bringup": begin
        bringup = new(env);
        return bringup;
      end
      "tseq_lock": begin
        tseq_lock = new(env);
        return tseq_lock;
      end
      "tseq_full": begin
        tseq_full = new(env);
        return tseq_full;
      end
      "tseq_steps": begin
        tseq_steps = new(env);
        return tseq_steps;
      end
      "tseq_fail": begin
        tseq_fail = new(env);
        return tseq_fail;
      end
      "tseq_soft_reset": begin
        tseq_soft_reset = new(env);
        return tseq_soft_reset;
      end
      "tseq_ppm": begin
        tseq_ppm = new(env);
        return tseq_ppm;
      end
      "tseq_adapt": begin
        tseq_adapt = new(env);
        return tseq_adapt;
      end
      "tseq_stale_lock": begin
        tseq_stale_lock = new(env);
        return tseq_stale_lock;
      end
      default: return null;
    endcase
  endfunction

endpackage
