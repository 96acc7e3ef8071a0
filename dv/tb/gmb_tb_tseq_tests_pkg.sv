// Top-level tests of the training sequencer: bring-up of every line, the lock step and restarts

package gmb_tb_tseq_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;
  import gmb_tb_slv_tests_pkg::*;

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

    // Correlator and job registers for one size, normalised for its averaging length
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

  // Every line of the line card trained at once from power-up through the solver's job queue.
  // The figure runs from the release of reset to the end of the last line's sequence.
  class gmb_test_bringup extends gmb_tseq_test;
    gmb_tseq_size_t size;

    function new(gmb_tb_env env);
      super.new(env);
      size = small_size();
      void'($value$plusargs("BRINGUP_LOG2N=%d", size.log2n));
      void'($value$plusargs("BRINGUP_TAPS=%d", size.taps));
      void'($value$plusargs("BRINGUP_WINDOW=%d", size.window));
      void'($value$plusargs("BRINGUP_DELAYS=%d", size.delays));
      void'($value$plusargs("BRINGUP_PERIODS_LOG2=%d", size.periods_log2));
      min_checks = 4 * (2 * 32 + 10);
    endfunction

    task body();
      int lines = env.build.num_lines;
      int stage[4];
      int value;
      int status;
      int in_flight;
      int most_in_flight = 0;
      int finished = 0;
      longint job_end[4];
      longint done_cycle[4];
      longint last_done = 0;
      longint total;
      longint released = env.state.release_cycle;

      if (!env.build.line_card) begin
        gmb_tb_log::error("bringup needs the line card");
        return;
      end
      gmb_tb_log::note($sformatf("N = %0d, %0d taps, window %0d, %0d delays, 2^%0d periods a pass",
                                 1 << size.log2n, size.taps, size.window, size.delays,
                                 size.periods_log2));

      // Firmware's part: training symbol, pass-through bank, job registers
      for (int line = 0; line < lines; line++) begin
        training_line(line, size.log2n, 0, line + 1, 40.0);
        sequence_setup(line, size);
        env.line_wr(line, env.regs.line_irq_enable,
                    hdr("LINE_IRQ_TSEQ_DONE_MASK") | hdr("LINE_IRQ_TSEQ_FAILED_MASK"));
      end
      for (int line = 0; line < lines; line++) env.enable_line(line);
      for (int line = 0; line < lines; line++) begin
        expect_accepted(line, hdr("TSEQ_CMD"), 1, "sequence start");
        stage[line] = 0;
      end

      // 0 correlating, 1 held while its job waits or runs, 2 switching, 3 done
      while (finished < lines) begin
        in_flight = 0;
        for (int line = 0; line < lines; line++) begin
          case (stage[line])
            0: begin
              read_sequence(line, value);
              if (field(value, "TSEQ_STATUS_STEP") >= hdr("TSEQ_STEP_SOLVE") ||
                  !(value & hdr("TSEQ_STATUS_BUSY_MASK"))) begin
                env.hold_line(line, 0);
                stage[line] = 1;
              end
            end
            1: begin
              env.line_rd(line, hdr("SLV_STATUS"), status);
              if (status & hdr("SLV_STATUS_BUSY_MASK")) in_flight++;
              else begin
                job_end[line] = env.state.cycle;
                expect_field($sformatf("line %0d RESULT", line),
                             field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
                read_results(line);
                read_banks(line);
                env.afe.start(line, 0);
                stage[line] = 2;
              end
            end
            2: begin
              read_sequence(line, value);
              if (!(value & hdr("TSEQ_STATUS_BUSY_MASK"))) begin
                done_cycle[line] = env.state.cycle;
                if (done_cycle[line] > last_done) last_done = done_cycle[line];
                expect_field($sformatf("line %0d DONE", line), field(value, "TSEQ_STATUS_DONE"),
                             1);
                expect_field($sformatf("line %0d FAILED", line),
                             field(value, "TSEQ_STATUS_FAILED"), 0);
                gmb_trn_data(line, 1);
                stage[line] = 3;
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
                         "line %0d: job ended at cycle %0d, sequence done at cycle %0d after reset",
                         line,
                         job_end[line] - released,
                         done_cycle[line] - released
                         ));
      if (most_in_flight < 2) gmb_tb_log::error("the job queue never held two jobs");
      total = last_done - released;
      $display("GMB-BRINGUP N=%0d taps=%0d window=%0d delays=%0d cycles=%0d ms=%0.3f",
               1 << size.log2n, size.taps, size.window, size.delays, total,
               real'(total) / (ClockMhz * 1000.0));

      // Data through every new bank, then both banks and the interrupts read back
      for (int line = 0; line < lines; line++) env.wait_fft_symbols(line, 2);
      env.drain();
      for (int line = 0; line < lines; line++) begin
        env.line_rd(line, env.regs.line_irq_status, value);
        read_sequence(line, value);
        read_results(line);
        read_banks(line);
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

  function automatic gmb_tb_test make_tseq_test(string name, gmb_tb_env env);
    gmb_test_bringup bringup;
    gmb_test_tseq_lock tseq_lock;
    case (name)
      "bringup": begin
        bringup = new(env);
        return bringup;
      end
      "tseq_lock": begin
        tseq_lock = new(env);
        return tseq_lock;
      end
      default: return null;
    endcase
  endfunction

endpackage
