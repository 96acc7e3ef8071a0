// Sequencer tests with the reference symbol lost or discarded after the framer

package gmb_tb_seqfault_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;
  import gmb_tb_slv_tests_pkg::*;
  import gmb_tb_tseq_tests_pkg::*;

  localparam int ReferenceTagBit = 20;
  localparam int ReferencePeriods = 16;
  localparam int SeqMask = 16'hFFFF;
  localparam int WatchLimit = 3_000_000;

  virtual class gmb_seqfault_test extends gmb_tseq_test;
    gmb_fault_e fault;
    int         line;
    int         skipped_before;
    int         unmatched_before;
    bit         fault_planned;

    function new(gmb_tb_env env, gmb_fault_e fault);
      super.new(env);
      this.fault = fault;
      min_checks = 5000;
    endfunction

    // The FFT engine numbers its faults by returned symbol, so we wait for the line's next
    // reference symbol to enter it and plan the fault for that symbol's place in the queue.
    // Its return is at least latency_min cycles away, so one look per cycle never misses it.
    task plan_reference_fault();
      longint start = env.state.cycle;
      forever begin
        @(negedge env.vif.clk);
        foreach (env.fft.waiting[index]) begin
          gmb_fft_item item = env.fft.waiting[index];
          if (item.line == line && ((item.tag >> ReferenceTagBit) & 1)) begin
            env.fft.fault_plan[env.fft.returned+index] = fault;
            gmb_tb_log::note($sformatf("line %0d: %s planned for reference tag 0x%06x", line,
                                       fault.name(), item.tag));
            fault_planned = 1;
            return;
          end
        end
        if (env.state.cycle - start > WatchLimit) begin
          gmb_tb_log::error($sformatf("line %0d: no reference symbol reached the FFT engine",
                                      line));
          fault_planned = 1;
          return;
        end
      end
    endtask

    function int line_seq(int value);
      return value & SeqMask;
    endfunction

    // Poll until the line's SEQ reaches the target, which must not be passed between two reads
    task wait_seq(int target, string what);
      int value;
      longint start = env.state.cycle;
      forever begin
        env.line_rd(line, env.regs.seq, value);
        if (line_seq(value) == (target & SeqMask)) return;
        if (((line_seq(value) - target) & SeqMask) < 16'h8000) begin
          gmb_tb_log::error($sformatf("%s: SEQ is %0d, past %0d", what, line_seq(value),
                                      target & SeqMask));
          return;
        end
        if (env.state.cycle - start > WatchLimit) begin
          gmb_tb_log::error($sformatf("%s: SEQ %0d not reached", what, target & SeqMask));
          return;
        end
        env.cycles(100);
      end
    endtask

    task read_fault_counts(output int skipped, output int unmatched);
      env.global_rd(env.regs.desc_skipped_count, skipped);
      env.global_rd(env.regs.sym_unmatched_count, unmatched);
    endtask

    // Failed REFERENCE at a quiescent point: status, step and line events, and what the FEQ saw
    task expect_reference_failed(string what, int steps_before = 0);
      int value;
      int skipped;
      int unmatched;
      env.drain();
      expect_sequence(line, 0, 1, 1, hdr("TSEQ_STEP_REFERENCE"), what);
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field({what, ": TSEQ_FAILED"}, (value & hdr("LINE_IRQ_TSEQ_FAILED_MASK")) != 0, 1);
      expect_field({what, ": TSEQ_DONE"}, (value & hdr("LINE_IRQ_TSEQ_DONE_MASK")) != 0, 0);
      expect_field({what, ": TRAIN_DONE"}, (value & hdr("LINE_IRQ_TRAIN_DONE_MASK")) != 0, 0);
      env.line_rd(line, env.regs.status, value);
      expect_field({what, ": TRAIN_AVERAGED"}, (value & hdr("STATUS_TRAIN_AVERAGED_MASK")) != 0, 1);
      expect_field({what, ": REF_PENDING"}, (value & hdr("STATUS_REF_PENDING_MASK")) != 0, 0);
      read_fault_counts(skipped, unmatched);
      expect_field({what, ": descriptors skipped"}, skipped - skipped_before, 1);
      expect_field({what, ": symbols unmatched"}, unmatched - unmatched_before,
                   (fault == FaultWrongTag) ? 1 : 0);
      if (env.fft.faults_done.exists(fault) == 0)
        gmb_tb_log::error({what, ": the FFT engine injected no fault"});
      read_status_all(line);
      expect_step_irqs(line, steps_before | step_failed(hdr("TSEQ_STEP_REFERENCE")), what);
    endtask

    // The line runs on after the failure, every demapper beat checked against the model
    task run_on(string what);
      resume();
      env.wait_dmp_symbols(line, 20);
      env.drain();
      read_status_all(line);
      read_coefficients(line, 9);
      gmb_tb_log::note($sformatf("line %0d: %s, 20 data symbols after the failure", line, what));
    endtask

    // REFERENCE alone on the average still waiting, which must now succeed
    task reference_again(string what);
      int value;
      resume();
      start_steps(line, hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_REFERENCE"), 0, what);
      wait_end(line, what);
      env.drain();
      expect_sequence(line, 0, 1, 0, hdr("TSEQ_STEP_REFERENCE"), what);
      env.line_rd(line, env.regs.line_irq_status, value);
      expect_field({what, ": TRAIN_DONE"}, (value & hdr("LINE_IRQ_TRAIN_DONE_MASK")) != 0, 1);
      expect_field({what, ": TSEQ_DONE"}, (value & hdr("LINE_IRQ_TSEQ_DONE_MASK")) != 0, 1);
      expect_field({what, ": TSEQ_FAILED"}, (value & hdr("LINE_IRQ_TSEQ_FAILED_MASK")) != 0, 0);
      expect_step_irqs(line, steps_done(hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_REFERENCE")),
                       what);
      read_status_all(line);
      read_coefficients(line, 9);
    endtask

    task average_alone(string what);
      resume();
      start_steps(line, hdr("TSEQ_STEP_AVERAGE"), hdr("TSEQ_STEP_AVERAGE"), 0, what);
      wait_end(line, what);
      env.drain();
      expect_sequence(line, 0, 1, 0, hdr("TSEQ_STEP_AVERAGE"), what);
      expect_step_irqs(line, steps_done(hdr("TSEQ_STEP_AVERAGE"), hdr("TSEQ_STEP_AVERAGE")),
                       what);
      read_status_all(line);
    endtask

    // Our line and the bystanders run again after a drain
    task resume();
      env.afe.start(line, 0);
      for (int other = 0; other < env.build.num_lines; other++)
        if (other != line && other != 3 && !env.afe.running[other]) env.afe.start(other, 0);
    endtask

    task setup();
      line = env.build.line_card ? 2 : 0;
      full_setup(line, 16, 1, 0);
      bystanders(line);
      env.line_wr(line, env.regs.line_irq_enable,
                  hdr("LINE_IRQ_TSEQ_DONE_MASK") | hdr("LINE_IRQ_TSEQ_FAILED_MASK"));
      env.line_wr(line, hdr("TSEQ_IRQ_ENABLE"), hdr("TSEQ_IRQ_ALL_MASK"));
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);
    endtask
  endclass

  // REFERENCE alone after an average: once with no fault, then with the fault, then again
  class gmb_test_tseq_ref_alone extends gmb_seqfault_test;
    function new(gmb_tb_env env, gmb_fault_e fault);
      super.new(env, fault);
    endfunction

    task body();
      int base;
      setup();

      // No fault
      average_alone("first AVERAGE");
      reference_again("REFERENCE without a fault");
      gmb_tb_cover::hit("tseq_reference_plain");

      // Faulted reference symbol, requested with the line held so its SEQ is known
      average_alone("second AVERAGE");
      read_fault_counts(skipped_before, unmatched_before);
      env.hold_line(line);
      env.line_rd(line, env.regs.seq, base);
      fault_planned = 0;
      fork
        plan_reference_fault();
      join_none
      start_steps(line, hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_REFERENCE"), 0,
                  "REFERENCE with a faulted symbol");
      resume();
      wait (fault_planned);

      // Still waiting one period before the deadline, failed in the period that reaches it
      wait_seq(line_seq(base) + ReferencePeriods - 1, "period before the deadline");
      env.drain();
      expect_sequence(line, 1, 0, 0, hdr("TSEQ_STEP_REFERENCE"), "period before the deadline");
      read_status_all(line);
      resume();
      wait_seq(line_seq(base) + ReferencePeriods, "period of the deadline");
      expect_reference_failed("REFERENCE with a faulted symbol");
      gmb_tb_cover::hit($sformatf("tseq_reference_timeout_%s", fault.name()));

      run_on("REFERENCE failed");
      reference_again("REFERENCE after the failure");
      resume();
      env.wait_dmp_symbols(line, 4);
    endtask
  endclass

  // Whole sequence with the reference symbol lost, then REFERENCE to DATA to data mode
  class gmb_test_tseq_ref_full extends gmb_seqfault_test;
    function new(gmb_tb_env env, gmb_fault_e fault);
      super.new(env, fault);
    endfunction

    task body();
      int status;
      longint cycles;
      setup();
      read_fault_counts(skipped_before, unmatched_before);

      // Lock, correlation and the job with the line held
      fault_planned = 0;
      fork
        plan_reference_fault();
      join_none
      start_steps(line, hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_DATA"));
      wait_step(line, hdr("TSEQ_STEP_SOLVE"), "SOLVE");
      env.hold_line(line, 0);
      wait_job(line, "sequencer job", status, cycles);
      expect_field("RESULT", field(status, "SLV_STATUS_RESULT"), hdr("SLV_RESULT_OK"));
      read_results(line);
      read_banks(line);
      resume();

      // Switch, average, then the faulted reference
      wait (fault_planned);
      wait_end(line, "whole sequence with a faulted reference");
      expect_reference_failed("whole sequence with a faulted reference",
                              steps_done(hdr("TSEQ_STEP_LOCK"), hdr("TSEQ_STEP_AVERAGE")));
      gmb_tb_cover::hit($sformatf("tseq_full_reference_timeout_%s", fault.name()));
      run_on("whole sequence failed in REFERENCE");

      // Second sequence from REFERENCE to data mode
      gmb_trn_data(line, 1);
      resume();
      start_steps(line, hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_DATA"), 0,
                  "REFERENCE to DATA after the failure");
      wait_end(line, "REFERENCE to DATA after the failure");
      env.wait_dmp_symbols(line, 8);
      env.drain();
      expect_sequence(line, 0, 1, 0, hdr("TSEQ_STEP_DATA"), "REFERENCE to DATA after the failure");
      expect_step_irqs(line, steps_done(hdr("TSEQ_STEP_REFERENCE"), hdr("TSEQ_STEP_DATA")),
                       "REFERENCE to DATA after the failure");
      read_status_all(line);
      read_coefficients(line, 9);
    endtask
  endclass

  function automatic gmb_tb_test make_seqfault_test(string name, gmb_tb_env env);
    gmb_test_tseq_ref_alone ref_alone;
    gmb_test_tseq_ref_full  ref_full;
    case (name)
      "tseq_ref_lost": begin
        ref_alone = new(env, FaultLostSymbol);
        return ref_alone;
      end
      "tseq_ref_tag": begin
        ref_alone = new(env, FaultWrongTag);
        return ref_alone;
      end
      "tseq_ref_lost_full": begin
        ref_full = new(env, FaultLostSymbol);
        return ref_full;
      end
      default: return null;
    endcase
  endfunction

endpackage
