// Top-level tests of TEQ training: solver jobs, their interlocks and the training sequencer

package gmb_tb_slv_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;

  import "DPI-C" function int gmb_slv_dpi_loop(
    input int seed,
    input int kind,
    input int taps,
    input int window,
    input int delays,
    input int log2n,
    input int avg_exp,
    input int product_shift,
    input int snr_db,
    output int delay0,
    output longint words[350]
  );

  localparam int Taps = 8;
  localparam int Window = 16;
  localparam int Delays = 4;
  localparam int Iterations = 24;
  localparam int PeriodsLog2 = 1;
  localparam int ProductShift = 6;
  localparam int LoopTail = 0;
  localparam int LoopSilent = 2;
  localparam int LoopDc = 3;
  localparam int JobLimit = 1_500_000;

  virtual class gmb_slv_test extends gmb_train_test;
    function new(gmb_tb_env env);
      super.new(env);
    endfunction

    function int hdr(string name);
      return gmb_hdr(name);
    endfunction

    function int field(int value, string name);
      int mask = hdr({name, "_MASK"});
      return (value & mask) >> hdr({name, "_SHIFT"});
    endfunction

    // Job registers, and the correlator's to match
    task job_setup(int line, int delay0, int cor_exp, int rxx_exp);
      int cfg0 = Taps | (Window << hdr("SLV_CFG0_WINDOW_SHIFT")) |
          (Delays << hdr("SLV_CFG0_DELAYS_SHIFT"));
      expect_accepted(line, hdr("COR_CFG0"), cfg0, "COR_CFG0");
      expect_accepted(line, hdr("COR_CFG1"),
                      delay0 | (PeriodsLog2 << hdr("COR_CFG1_PERIODS_LOG2_SHIFT")) |
                          (ProductShift << hdr("COR_CFG1_SHIFT_SHIFT")), "COR_CFG1");
      expect_accepted(line, hdr("SLV_CFG0"), cfg0, "SLV_CFG0");
      expect_accepted(line, hdr("SLV_CFG1"),
                      delay0 | (Iterations << hdr("SLV_CFG1_ITERATIONS_SHIFT")), "SLV_CFG1");
      expect_accepted(line, hdr("SLV_EXP0"), cor_exp | (rxx_exp << hdr("SLV_EXP0_RXX_EXP_SHIFT")),
                      "SLV_EXP0");
    endtask

    // Correlation words of a synthesized loop, written through the table window
    task load_words(int line, int kind, int seed, output int delay0);
      longint words[350];
      void'(gmb_slv_dpi_loop(seed, kind, Taps, Window, Delays, 9, 2, 0, 40, delay0, words));
      for (int entry = 0; entry < 350; entry++) begin
        env.line_wr(line, hdr("COR_TABLE") + 8 * entry, words[entry][31:0]);
        env.line_wr(line, hdr("COR_TABLE") + 8 * entry + 4, words[entry][63:32]);
      end
    endtask

    // Poll until the job ends; returns the cycles it took from the call
    task wait_job(int line, string what, output int status, output longint cycles);
      longint start = env.state.cycle;
      forever begin
        env.line_rd(line, hdr("SLV_STATUS"), status);
        if (!(status & hdr("SLV_STATUS_BUSY_MASK"))) break;
        if (env.state.cycle - start > JobLimit) begin
          gmb_tb_log::error($sformatf("%s: solver job still busy after %0d cycles", what, JobLimit));
          break;
        end
        env.cycles(2);
      end
      cycles = env.state.cycle - start;
    endtask

    task read_results(int line);
      int value;
      env.line_rd(line, hdr("SLV_DELAY"), value);
      env.line_rd(line, hdr("SLV_MSE"), value);
      env.line_rd(line, hdr("SLV_FAILED"), value);
      env.line_rd(line, hdr("SLV_RESIDUAL"), value);
      env.line_rd(line, hdr("SLV_SCALE"), value);
    endtask

    // Both banks, every tap checked by the model
    task read_banks(int line);
      int value;
      for (int tap = 0; tap < 32; tap++) begin
        env.line_rd(line, hdr("TEQ_BANK0") + 4 * tap, value);
        env.line_rd(line, hdr("TEQ_BANK1") + 4 * tap, value);
      end
    endtask
  endclass

  // One line trained by its sequencer, then data through the new bank
  class gmb_test_teq_train extends gmb_slv_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 600;
    endfunction

    task body();
      int line = env.build.line_card ? 2 : 0;
      int value;
      int status;
      longint cycles;
      longint start;
      longint solve_cycles;

      training_line(line, 9, 0, 2, 40.0);
      job_setup(line, 3, PeriodsLog2 + 9, 9);
      expect_accepted(line, hdr("TSEQ_CFG"), 15'h7fff, "TSEQ_CFG of -1");
      expect_refused(line, hdr("TSEQ_CMD"), 1, "sequence start on a disabled line");
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);
      start = env.state.cycle;
      expect_accepted(line, hdr("TSEQ_CMD"), 1, "sequence start");
      expect_refused(line, hdr("TSEQ_CMD"), 1, "second sequence start");
      expect_refused(line, hdr("COR_CMD"), 1, "correlator start while the sequence runs");
      expect_refused(line, hdr("OFFSET"), 4, "offset while the sequence runs");
      expect_refused(line, hdr("TSEQ_CFG"), 0, "TSEQ_CFG while the sequence runs");

      // Hold the samples once the job is queued, so the switch period is known
      forever begin
        env.line_rd(line, hdr("TSEQ_STATUS"), value);
        if (field(value, "TSEQ_STATUS_STEP") >= hdr("TSEQ_STEP_SOLVE") ||
            !(value & hdr("TSEQ_STATUS_BUSY_MASK")))
          break;
        if (env.state.cycle - start > 2_000_000) begin
          gmb_tb_log::error("sequence never left CORRELATE");
          return;
        end
        env.cycles(20);
      end
      env.hold_line(line, 0);
      env.line_rd(line, hdr("SLV_STATUS"), status);
      if (!(status & hdr("SLV_STATUS_BUSY_MASK")))
        gmb_tb_log::error("solver job ended before the samples were held; rerun needs a larger job");
      wait_job(line, "sequencer job", status, solve_cycles);
      expect_field("RESULT of the sequencer's job", field(status, "SLV_STATUS_RESULT"),
                   hdr("SLV_RESULT_OK"));
      env.line_rd(line, hdr("TSEQ_STATUS"), value);
      expect_field("TSEQ step after the job", field(value, "TSEQ_STATUS_STEP"),
                   hdr("TSEQ_STEP_SWITCH"));
      read_results(line);
      read_banks(line);
      env.line_rd(line, hdr("SLV_DELAY"), value);
      gmb_tb_log::note($sformatf("line %0d chose delay %0d, solver took under %0d cycles", line,
                                 value & 'h3ff, solve_cycles));

      // Switch with the offset, then data symbols through the new bank
      env.afe.start(line, 0);
      wait_bits(env.regs.line_addr(line, hdr("TSEQ_STATUS")), hdr("TSEQ_STATUS_BUSY_MASK"), 0,
                "end of the sequence");
      env.line_rd(line, hdr("TSEQ_STATUS"), value);
      expect_field("TSEQ_STATUS DONE", field(value, "TSEQ_STATUS_DONE"), 1);
      expect_field("TSEQ_STATUS FAILED", field(value, "TSEQ_STATUS_FAILED"), 0);
      gmb_tb_log::note($sformatf("training from start to switch took %0d cycles",
                                 env.state.cycle - start));
      gmb_trn_data(line, 1);
      env.wait_fft_symbols(line, 4);
      env.drain();
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field("TSEQ_DONE and SLV_DONE",
                   value & (hdr("LINE_IRQ_TSEQ_DONE_MASK") | hdr("LINE_IRQ_SLV_DONE_MASK")),
                   hdr("LINE_IRQ_TSEQ_DONE_MASK") | hdr("LINE_IRQ_SLV_DONE_MASK"));
      read_banks(line);
      env.line_rd(line, env.regs.status, value);
    endtask
  endclass

  // Every refused action with a job in flight, and a soft reset at the job's end
  class gmb_test_slv_interlock extends gmb_slv_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 300;
    endfunction

    task refusals(int line, string when);
      expect_refused(line, hdr("COR_CMD"), 1, {"correlator restart ", when});
      expect_refused(line, env.regs.cmd, env.regs.cmd_bank_switch, {"bank switch ", when});
      expect_refused(line, hdr("COR_TABLE") + 16, 7, {"correlation word 0 ", when});
      expect_refused(line, hdr("COR_TABLE") + 20, 7, {"correlation word 1 ", when});
      expect_refused(line, hdr("TEQ_BANK1") + 8, 5, {"inactive bank ", when});
      expect_refused(line, hdr("SLV_CMD"), 1, {"second job ", when});
      expect_refused(line, hdr("SLV_CFG0"), Taps | (Window << 8) | (Delays << 16),
                     {"SLV_CFG0 ", when});
      expect_refused(line, hdr("SLV_EXP1"), 0, {"SLV_EXP1 ", when});
    endtask

    task body();
      int line = 0;
      int delay0;
      int status;
      longint cycles;
      longint job_cycles;
      int value;
      int ahead[3] = '{48, 16, 6};

      // Job running
      load_words(line, LoopTail, env.seed, delay0);
      job_setup(line, delay0, 2, 0);
      expect_accepted(line, hdr("SLV_CMD"), 1, "job start");
      refusals(line, "with the job running");
      wait_job(line, "first job", status, job_cycles);
      expect_field("RESULT", field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
      read_results(line);
      read_banks(line);
      gmb_tb_log::note($sformatf("job of %0d taps, %0d window, %0d delays took %0d cycles", Taps,
                                 Window, Delays, job_cycles));

      // Job queued behind two other lines' jobs
      if (env.build.line_card) begin
        for (int other = 0; other < 3; other++) begin
          load_words(other, LoopTail, env.seed + other, delay0);
          job_setup(other, delay0, 2, 0);
        end
        for (int other = 0; other < 3; other++)
          expect_accepted(other, hdr("SLV_CMD"), 1, "job start");
        refusals(2, "with the job queued");
        for (int other = 0; other < 3; other++) begin
          wait_job(other, "queued job", status, cycles);
          expect_field("RESULT", field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
          read_results(other);
          read_banks(other);
        end
        gmb_tb_cover::hit("slv_job_queued");
      end

      // A pending bank switch refuses a job
      plain_line(line, 9, 0);
      env.enable_line(line);
      env.hold_line(line);
      expect_accepted(line, env.regs.cmd, env.regs.cmd_bank_switch, "bank switch");
      expect_refused(line, hdr("SLV_CMD"), 1, "job start while BANK_PENDING");
      expect_refused(line, hdr("TSEQ_CMD"), 1, "sequence start while BANK_PENDING");
      expect_accepted(line, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset");
      expect_accepted(line, env.regs.ctrl, 0, "disable");

      // Soft reset in the last cycles of the job, where it writes its taps
      foreach (ahead[index]) begin
        int early = ahead[index];
        expect_accepted(line, hdr("SLV_CMD"), 1, "job start");
        env.cycles(int'(job_cycles) - early);
        expect_accepted(line, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset at the job's end");
        wait_job(line, "aborted job", status, cycles);
        expect_field($sformatf("RESULT after a soft reset %0d cycles before the end", early),
                     field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_ABORTED"));
        read_results(line);
        read_banks(line);
      end
      env.drain();
      env.line_rd(line, env.regs.line_irq_status, value);
    endtask
  endclass

  // A silent and a DC-only line end in the conditioning flag, through the sequencer
  class gmb_test_train_singular extends gmb_slv_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 200;
    endfunction

    task one(int line, int level, string what);
      int value;
      int status;
      longint cycles;
      longint start = env.state.cycle;
      training_line(line, 9, 0, 2, 40.0);
      gmb_trn_constant(line, 9, level);
      job_setup(line, 3, PeriodsLog2 + 9, 9);
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);
      expect_accepted(line, hdr("TSEQ_CMD"), 1, "sequence start");
      wait_bits(env.regs.line_addr(line, hdr("TSEQ_STATUS")), hdr("TSEQ_STATUS_BUSY_MASK"), 0,
                {"end of the sequence on a ", what}, 2_500_000);
      env.line_rd(line, hdr("TSEQ_STATUS"), value);
      expect_field({"FAILED on a ", what}, field(value, "TSEQ_STATUS_FAILED"), 1);
      expect_field({"step on a ", what}, field(value, "TSEQ_STATUS_STEP"), hdr("TSEQ_STEP_SOLVE"));
      env.line_rd(line, hdr("SLV_STATUS"), status);
      expect_field({"RESULT on a ", what}, field(status, "SLV_STATUS_RESULT"),
                   hdr("SLV_RESULT_COND"));
      read_results(line);
      read_banks(line);
      gmb_tb_log::note($sformatf("%s ended in COND after %0d cycles", what,
                                 env.state.cycle - start));
      env.drain();
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field({"TSEQ_FAILED and SLV_FAILED on a ", what},
                   value & (hdr("LINE_IRQ_TSEQ_FAILED_MASK") | hdr("LINE_IRQ_SLV_FAILED_MASK")),
                   hdr("LINE_IRQ_TSEQ_FAILED_MASK") | hdr("LINE_IRQ_SLV_FAILED_MASK"));
      expect_accepted(line, env.regs.line_irq_status, -1, "clear");
      expect_accepted(line, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset");
      expect_accepted(line, env.regs.ctrl, 0, "disable");
      gmb_m_quiescent(0);
      env.afe.quiescent = 0;
    endtask

    task body();
      one(0, 0, "silent line");
      one(0, 1000, "DC-only line");
    endtask
  endclass

  // Four lines with different N and training symbols trained at once through the job queue
  class gmb_test_train_lines extends gmb_slv_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 1000;
    endfunction

    task body();
      int log2n[4] = '{10, 10, 9, 9};
      int stage[4];
      int value;
      int status;
      int queued;
      int most_queued = 0;
      longint cycles;
      longint start;

      if (!env.build.line_card) begin
        gmb_tb_log::error("train_lines needs the line card");
        return;
      end
      for (int line = 0; line < 4; line++) begin
        training_line(line, log2n[line], 0, line + 1, 40.0);
        job_setup(line, 3, PeriodsLog2 + log2n[line], log2n[line]);
        env.enable_line(line);
      end
      env.wait_fft_symbols(0, 1);
      start = env.state.cycle;
      for (int line = 0; line < 4; line++) expect_accepted(line, hdr("TSEQ_CMD"), 1, "start");

      // 0 correlating, 1 held while solving, 2 switching, 3 done
      while (stage[0] + stage[1] + stage[2] + stage[3] < 12) begin
        queued = 0;
        for (int line = 0; line < 4; line++) begin
          case (stage[line])
            0: begin
              env.line_rd(line, hdr("TSEQ_STATUS"), value);
              if (field(value, "TSEQ_STATUS_STEP") >= hdr("TSEQ_STEP_SOLVE")) begin
                env.hold_line(line, 0);
                stage[line] = 1;
              end
            end
            1: begin
              env.line_rd(line, hdr("SLV_STATUS"), status);
              if (status & hdr("SLV_STATUS_BUSY_MASK")) queued++;
              else begin
                expect_field($sformatf("line %0d RESULT", line),
                             field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
                env.line_rd(line, hdr("TSEQ_STATUS"), value);
                read_results(line);
                read_banks(line);
                env.afe.start(line, 0);
                stage[line] = 2;
              end
            end
            2: begin
              env.line_rd(line, hdr("TSEQ_STATUS"), value);
              if (!(value & hdr("TSEQ_STATUS_BUSY_MASK"))) begin
                expect_field($sformatf("line %0d DONE", line), field(value, "TSEQ_STATUS_DONE"),
                             1);
                gmb_trn_data(line, 1);
                gmb_tb_log::note($sformatf("line %0d trained after %0d cycles", line,
                                           env.state.cycle - start));
                stage[line] = 3;
              end
            end
            default: ;
          endcase
        end
        if (queued > most_queued) most_queued = queued;
        if (env.state.cycle - start > 5_000_000) begin
          gmb_tb_log::error("four lines did not finish training");
          return;
        end
        env.cycles(20);
      end
      gmb_tb_log::note($sformatf("at most %0d jobs in flight together", most_queued));
      if (most_queued < 2) gmb_tb_log::error("the job queue never held two jobs");
      for (int line = 0; line < 4; line++) env.wait_fft_symbols(line, 2);
      env.drain();
      for (int line = 0; line < 4; line++) begin
        env.line_rd(line, env.regs.line_irq_status, value);
        read_banks(line);
      end
    endtask
  endclass

  function automatic gmb_tb_test make_slv_test(string name, gmb_tb_env env);
    gmb_test_teq_train teq_train;
    gmb_test_slv_interlock slv_interlock;
    gmb_test_train_singular train_singular;
    gmb_test_train_lines train_lines;
    case (name)
      "teq_train": begin
        teq_train = new(env);
        return teq_train;
      end
      "slv_interlock": begin
        slv_interlock = new(env);
        return slv_interlock;
      end
      "train_singular": begin
        train_singular = new(env);
        return train_singular;
      end
      "train_lines": begin
        train_lines = new(env);
        return train_lines;
      end
      default: return null;
    endcase
  endfunction

endpackage
