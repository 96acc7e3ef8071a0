// Top-level tests for faults the other tests let through: power-on state and correlator restarts

package gmb_tb_signoff_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;
  import gmb_tb_agents_pkg::*;
  import gmb_tb_env_pkg::*;
  import gmb_tb_tests_pkg::*;
  import gmb_tb_train_tests_pkg::*;

  // Registers that read 0 after reset and stay 0 while nothing is dropped or refused
  class gmb_test_power_on extends gmb_tb_test;
    function new(gmb_tb_env env);
      super.new(env);
      min_checks = 4 * 256;
    endfunction

    task expect_quiet(string when);
      int value;
      int global_counters[6] = '{
          env.regs.desc_skipped_count,
          env.regs.sym_unmatched_count,
          env.regs.sym_short_count,
          env.regs.sym_long_count,
          env.regs.rec_missing_count,
          env.regs.afe_overrun_count
      };
      for (int line = 0; line < env.build.num_lines; line++) begin
        env.line_rd(line, env.regs.line_irq_status, value);
        expect_field($sformatf("line %0d IRQ_STATUS %s", line, when), value, 0);
        expect_line_reg(line, env.regs.drop_count, 0, {"DROP_COUNT ", when});
        expect_line_reg(line, env.regs.stuff_refused_count, 0, {"STUFF_REFUSED_COUNT ", when});
        expect_line_reg(line, env.regs.cor_status, 0, {"COR_STATUS ", when});
      end
      foreach (global_counters[index]) begin
        env.global_rd(global_counters[index], value);
        expect_field($sformatf("global counter 0x%0x %s", global_counters[index], when), value, 0);
      end
      env.global_rd(env.regs.global_irq_status, value);
      expect_field({"global IRQ_STATUS ", when}, value, 0);
      env.global_rd(env.regs.irq_lines, value);
      expect_field({"IRQ_LINES ", when}, value, 0);
    endtask

    // The design starts from the seed's random state, and the first reset must
    // clear every event that could reach a status register in its last cycle.
    task body();
      int value;
      expect_quiet("after power-on reset");
      for (int line = 0; line < env.build.num_lines; line++) begin
        env.line_rd(line, env.regs.status, value);
        expect_field($sformatf("line %0d STATUS after power-on reset", line), value, 0);
        env.line_rd(line, env.regs.sent_count, value);
        expect_field($sformatf("line %0d SENT_COUNT after power-on reset", line), value, 0);
      end

      // Every line runs from the first period with no backpressure, so no
      // symbol may be dropped, cut or left unmatched.
      for (int line = 0; line < env.build.num_lines; line++) begin
        plain_line(line, 9, 0, line);
        env.enable_line(line);
      end
      for (int line = 0; line < env.build.num_lines; line++) env.wait_dmp_symbols(line, 3);
      env.drain();
      for (int line = 0; line < env.build.num_lines; line++) begin
        env.line_rd(line, env.regs.line_irq_status, value);
        expect_field($sformatf("line %0d SYM_DROP", line), value & env.regs.line_irq_sym_drop, 0);
        expect_line_reg(line, env.regs.drop_count, 0, "DROP_COUNT after traffic");
      end
      env.global_rd(env.regs.global_irq_status, value);
      expect_field("global IRQ_STATUS after traffic", value, 0);
    endtask
  endclass

  // Correlator restarts while the running job clamps its sums
  class gmb_test_cor_restart extends gmb_train_test;
    int restarts;

    function new(gmb_tb_env env);
      super.new(env);
      restarts   = 2;
      min_checks = 100;
    endfunction

    task body();
      int line = env.build.line_card ? 2 : 0;
      int value;
      training_line(line, 9, 0, 2, 40.0);
      env.enable_line(line);
      env.wait_fft_symbols(line, 1);

      // Full-scale DC with no product shift: every ryy sum passes 2^47 - 1
      // after 2^17 samples, half way through a pass of 2^9 periods of 512.
      env.hold_line(line);
      gmb_trn_constant(line, 9, -32768);
      expect_accepted(
          line, env.regs.cor_cfg0,
          32 | (1 << env.regs.cor_cfg0_window_shift) | (1 << env.regs.cor_cfg0_delays_shift),
          "COR_CFG0");
      expect_accepted(line, env.regs.cor_cfg1, 9 << env.regs.cor_cfg1_periods_log2_shift,
                      "COR_CFG1");
      expect_accepted(line, env.regs.cor_cmd, env.regs.cor_cmd_start, "correlator start");
      env.afe.start(line, 0);

      // A restart clears SATURATED, and the new job is far from its own first
      // clamp when we look, so sums of the old job must no longer count.
      for (int restart = 0; restart < restarts; restart++) begin
        wait_bits(env.regs.line_addr(line, env.regs.cor_status), env.regs.cor_status_saturated,
                  env.regs.cor_status_saturated, "COR_STATUS.SATURATED", 2_000_000);
        env.cycles(env.rng.range(0, 2000));
        expect_accepted(line, env.regs.cor_cmd, env.regs.cor_cmd_start, "restart while saturated");
        env.cycles(100);
        env.line_rd(line, env.regs.cor_status, value);
        expect_field($sformatf("COR_STATUS after restart %0d", restart), value,
                     env.regs.cor_status_busy);
      end

      env.hold_line(line);
      expect_accepted(line, env.regs.cmd, env.regs.cmd_soft_reset, "soft reset ends the job");
    endtask
  endclass

  function automatic gmb_tb_test make_signoff_test(string name, gmb_tb_env env);
    gmb_test_power_on power_on;
    gmb_test_cor_restart cor_restart;
    case (name)
      "power_on": begin
        power_on = new(env);
        return power_on;
      end
      "cor_restart": begin
        cor_restart = new(env);
        return cor_restart;
      end
      default: return null;
    endcase
  endfunction

endpackage
