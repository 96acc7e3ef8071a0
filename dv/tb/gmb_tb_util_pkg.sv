// Testbench basics: random source, build, register map, error log

package gmb_tb_util_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;

  // Seeded generator for bulk stimulus (xorshift64*)
  class gmb_tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      longint unsigned span;
      if (high <= low) return low;
      span = longint'(high) - longint'(low) + 1;
      return low + int'((next() >> 11) % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function int word();
      return int'(next() >> 32);
    endfunction
  endclass

  // Build under test
  class gmb_tb_build;
    int num_lines;
    int log2n_max;
    int samples_per_beat;
    bit line_card;

    function new(bit line_card);
      this.line_card = line_card;
      num_lines = line_card ? 4 : 1;
      log2n_max = line_card ? 13 : 14;
      samples_per_beat = line_card ? 1 : 2;
    endfunction

    function int n_max();
      return 1 << log2n_max;
    endfunction
  endclass

  // Error log shared by every component
  class gmb_tb_log;
    static int errors = 0;
    static int shown = 0;
    static string first_error = "";

    static function void error(string text);
      errors++;
      if (first_error == "") first_error = text;
      if (shown < 200) begin
        $display("GMB-TB ERROR t=%0t ps %s", $time, text);
        shown++;
      end
    endfunction

    static function void note(string text);
      $display("GMB-TB t=%0t ps %s", $time, text);
    endfunction
  endclass

  // Named cover points, counted here and printed at the end of every test
  class gmb_tb_cover;
    static longint hits[string];

    static function void hit(string name);
      if (hits.exists(name)) hits[name]++;
      else hits[name] = 1;
    endfunction

    static function void report();
      foreach (hits[name]) $display("GMB-COVER %s %0d", name, hits[name]);
    endfunction
  endclass

  // Register map, every offset and field from the register header
  class gmb_tb_regs;
    int line_stride;
    int global_base;

    // Line registers
    int ctrl;
    int cmd;
    int frame;
    int offset;
    int teq;
    int slope;
    int vcxo;
    int load_swap;
    int status;
    int seq;
    int line_irq_status;
    int line_irq_enable;
    int drop_count;
    int sent_count;
    int stuff_refused_count;

    // Line tables
    int teq_bank0;
    int teq_bank1;
    int feq_gain;
    int load_bank0;
    int load_bank1;
    int ref_window;
    int fcoef;
    int gain_unity;

    // Global registers
    int id;
    int build_reg;
    int scratch;
    int global_irq_status;
    int global_irq_enable;
    int irq_lines;
    int desc_skipped_count;
    int sym_unmatched_count;
    int sym_short_count;
    int sym_long_count;
    int rec_missing_count;
    int afe_overrun_count;

    // Fields
    int ctrl_enable;
    int ctrl_adapt;
    int ctrl_track;
    int cmd_soft_reset;
    int cmd_slip;
    int cmd_stuff;
    int cmd_bank_switch;
    int cmd_ref_send;
    int frame_ce_shift;
    int status_active_bank;
    int status_bank_pending;
    int status_slip_pending;
    int status_stuff_pending;
    int status_offset_pending;
    int status_frame_pending;
    int status_ref_pending;
    int status_load_armed;
    int status_active_load_bank;
    int line_irq_sym_drop;
    int line_irq_stuff_refused;
    int line_irq_bank_switched;
    int line_irq_load_swapped;
    int line_irq_frame_applied;
    int line_irq_offset_applied;
    int line_irq_ref_sent;
    int line_irq_all;
    int global_irq_afe_overrun;
    int global_irq_desc_skipped;
    int global_irq_sym_unmatched;
    int global_irq_sym_short;
    int global_irq_sym_long;
    int global_irq_rec_missing;
    int global_irq_all;
    int fcoef_exp_shift;
    int status_gen_shift;
    int status_epoch_shift;
    int seq_ref_count_shift;
    int id_value;

    // FEQ adaptation and training, correlator
    int feq_adapt;
    int feq_epower;
    int feq_train;
    int feq_scale;
    int feq_train_status;
    int cor_cfg0;
    int cor_cfg1;
    int cor_cmd;
    int cor_status;
    int facc;
    int cor_table;
    int cmd_train_start;
    int cmd_epower_start;
    int status_train_busy;
    int status_train_averaged;
    int status_epower_busy;
    int status_coef_busy;
    int line_irq_train_done;
    int line_irq_epower_done;
    int line_irq_cor_done;
    int feq_train_epoch_shift;
    int feq_scale_exponent_shift;
    int feq_train_status_symbols_shift;
    int cor_cfg0_window_shift;
    int cor_cfg0_delays_shift;
    int cor_cfg1_periods_log2_shift;
    int cor_cfg1_shift_shift;
    int cor_cfg0_reset;
    int cor_cmd_start;
    int cor_status_busy;
    int cor_status_done;
    int cor_status_saturated;
    int cor_entries;

    int missing;

    function int get(string name);
      int value = gmb_hdr(name);
      if (value < 0) begin
        missing++;
        gmb_tb_log::error($sformatf("register header has no %s", name));
      end
      return value;
    endfunction

    function new();
      missing = 0;
      line_stride = get("GMB_LINE_STRIDE");
      global_base = get("GMB_GLOBAL_BASE");

      ctrl = get("GMB_CTRL");
      cmd = get("GMB_CMD");
      frame = get("GMB_FRAME");
      offset = get("GMB_OFFSET");
      teq = get("GMB_TEQ");
      slope = get("GMB_SLOPE");
      vcxo = get("GMB_VCXO");
      load_swap = get("GMB_LOAD_SWAP");
      status = get("GMB_STATUS");
      seq = get("GMB_SEQ");
      line_irq_status = get("GMB_LINE_IRQ_STATUS");
      line_irq_enable = get("GMB_LINE_IRQ_ENABLE");
      drop_count = get("GMB_DROP_COUNT");
      sent_count = get("GMB_SENT_COUNT");
      stuff_refused_count = get("GMB_STUFF_REFUSED_COUNT");

      teq_bank0 = get("GMB_TEQ_BANK0");
      teq_bank1 = get("GMB_TEQ_BANK1");
      feq_gain = get("GMB_FEQ_GAIN");
      load_bank0 = get("GMB_LOAD_BANK0");
      load_bank1 = get("GMB_LOAD_BANK1");
      ref_window = get("GMB_REF");
      fcoef = get("GMB_FCOEF");
      gain_unity = get("GMB_FEQ_GAIN_UNITY");

      id = get("GMB_ID");
      build_reg = get("GMB_BUILD");
      scratch = get("GMB_SCRATCH");
      global_irq_status = get("GMB_GLOBAL_IRQ_STATUS");
      global_irq_enable = get("GMB_GLOBAL_IRQ_ENABLE");
      irq_lines = get("GMB_IRQ_LINES");
      desc_skipped_count = get("GMB_DESC_SKIPPED_COUNT");
      sym_unmatched_count = get("GMB_SYM_UNMATCHED_COUNT");
      sym_short_count = get("GMB_SYM_SHORT_COUNT");
      sym_long_count = get("GMB_SYM_LONG_COUNT");
      rec_missing_count = get("GMB_REC_MISSING_COUNT");
      afe_overrun_count = get("GMB_AFE_OVERRUN_COUNT");

      ctrl_enable = get("GMB_CTRL_ENABLE_MASK");
      ctrl_adapt = get("GMB_CTRL_ADAPT_MASK");
      ctrl_track = get("GMB_CTRL_TRACK_MASK");
      cmd_soft_reset = get("GMB_CMD_SOFT_RESET_MASK");
      cmd_slip = get("GMB_CMD_SLIP_MASK");
      cmd_stuff = get("GMB_CMD_STUFF_MASK");
      cmd_bank_switch = get("GMB_CMD_BANK_SWITCH_MASK");
      cmd_ref_send = get("GMB_CMD_REF_SEND_MASK");
      frame_ce_shift = get("GMB_FRAME_CE_SHIFT");
      status_active_bank = get("GMB_STATUS_ACTIVE_BANK_MASK");
      status_bank_pending = get("GMB_STATUS_BANK_PENDING_MASK");
      status_slip_pending = get("GMB_STATUS_SLIP_PENDING_MASK");
      status_stuff_pending = get("GMB_STATUS_STUFF_PENDING_MASK");
      status_offset_pending = get("GMB_STATUS_OFFSET_PENDING_MASK");
      status_frame_pending = get("GMB_STATUS_FRAME_PENDING_MASK");
      status_ref_pending = get("GMB_STATUS_REF_PENDING_MASK");
      status_load_armed = get("GMB_STATUS_LOAD_ARMED_MASK");
      status_active_load_bank = get("GMB_STATUS_ACTIVE_LOAD_BANK_MASK");
      line_irq_sym_drop = get("GMB_LINE_IRQ_SYM_DROP_MASK");
      line_irq_stuff_refused = get("GMB_LINE_IRQ_STUFF_REFUSED_MASK");
      line_irq_bank_switched = get("GMB_LINE_IRQ_BANK_SWITCHED_MASK");
      line_irq_load_swapped = get("GMB_LINE_IRQ_LOAD_SWAPPED_MASK");
      line_irq_frame_applied = get("GMB_LINE_IRQ_FRAME_APPLIED_MASK");
      line_irq_offset_applied = get("GMB_LINE_IRQ_OFFSET_APPLIED_MASK");
      line_irq_ref_sent = get("GMB_LINE_IRQ_REF_SENT_MASK");
      line_irq_all = get("GMB_LINE_IRQ_ALL_MASK");
      global_irq_afe_overrun = get("GMB_GLOBAL_IRQ_AFE_OVERRUN_MASK");
      global_irq_desc_skipped = get("GMB_GLOBAL_IRQ_DESC_SKIPPED_MASK");
      global_irq_sym_unmatched = get("GMB_GLOBAL_IRQ_SYM_UNMATCHED_MASK");
      global_irq_sym_short = get("GMB_GLOBAL_IRQ_SYM_SHORT_MASK");
      global_irq_sym_long = get("GMB_GLOBAL_IRQ_SYM_LONG_MASK");
      global_irq_rec_missing = get("GMB_GLOBAL_IRQ_REC_MISSING_MASK");
      global_irq_all = get("GMB_GLOBAL_IRQ_ALL_MASK");
      fcoef_exp_shift = get("GMB_FCOEF_EXP_SHIFT");
      status_gen_shift = get("GMB_STATUS_GEN_SHIFT");
      status_epoch_shift = get("GMB_STATUS_EPOCH_SHIFT");
      seq_ref_count_shift = get("GMB_SEQ_REF_COUNT_SHIFT");
      id_value = get("GMB_ID_VALUE");

      feq_adapt = get("GMB_FEQ_ADAPT");
      feq_epower = get("GMB_FEQ_EPOWER");
      feq_train = get("GMB_FEQ_TRAIN");
      feq_scale = get("GMB_FEQ_SCALE");
      feq_train_status = get("GMB_FEQ_TRAIN_STATUS");
      cor_cfg0 = get("GMB_COR_CFG0");
      cor_cfg1 = get("GMB_COR_CFG1");
      cor_cmd = get("GMB_COR_CMD");
      cor_status = get("GMB_COR_STATUS");
      facc = get("GMB_FACC");
      cor_table = get("GMB_COR_TABLE");
      cmd_train_start = get("GMB_CMD_TRAIN_START_MASK");
      cmd_epower_start = get("GMB_CMD_EPOWER_START_MASK");
      status_train_busy = get("GMB_STATUS_TRAIN_BUSY_MASK");
      status_train_averaged = get("GMB_STATUS_TRAIN_AVERAGED_MASK");
      status_epower_busy = get("GMB_STATUS_EPOWER_BUSY_MASK");
      status_coef_busy = get("GMB_STATUS_COEF_BUSY_MASK");
      line_irq_train_done = get("GMB_LINE_IRQ_TRAIN_DONE_MASK");
      line_irq_epower_done = get("GMB_LINE_IRQ_EPOWER_DONE_MASK");
      line_irq_cor_done = get("GMB_LINE_IRQ_COR_DONE_MASK");
      feq_train_epoch_shift = get("GMB_FEQ_TRAIN_EPOCH_SHIFT");
      feq_scale_exponent_shift = get("GMB_FEQ_SCALE_EXPONENT_SHIFT");
      feq_train_status_symbols_shift = get("GMB_FEQ_TRAIN_STATUS_SYMBOLS_SHIFT");
      cor_cfg0_window_shift = get("GMB_COR_CFG0_WINDOW_SHIFT");
      cor_cfg0_delays_shift = get("GMB_COR_CFG0_DELAYS_SHIFT");
      cor_cfg1_periods_log2_shift = get("GMB_COR_CFG1_PERIODS_LOG2_SHIFT");
      cor_cfg1_shift_shift = get("GMB_COR_CFG1_SHIFT_SHIFT");
      cor_cfg0_reset = get("GMB_COR_CFG0_RESET");
      cor_cmd_start = get("GMB_COR_CMD_START_MASK");
      cor_status_busy = get("GMB_COR_STATUS_BUSY_MASK");
      cor_status_done = get("GMB_COR_STATUS_DONE_MASK");
      cor_status_saturated = get("GMB_COR_STATUS_SATURATED_MASK");
      cor_entries = get("GMB_COR_ENTRIES");
    endfunction

    function int line_addr(int line, int offset_in_line);
      return line * line_stride + offset_in_line;
    endfunction

    function int global_addr(int offset_in_global);
      return global_base + offset_in_global;
    endfunction

    // Table and command windows take full-word writes only
    function bit is_table(int addr);
      int offset_in_line;
      if (addr >= global_base) return 0;
      offset_in_line = addr % line_stride;
      return offset_in_line >= teq_bank0;
    endfunction
  endclass

endpackage
