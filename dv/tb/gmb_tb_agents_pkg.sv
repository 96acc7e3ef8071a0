// Port agents: APB master, AFE source, FFT engine, demapper sink and the port monitor

package gmb_tb_agents_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_tb_model_pkg::*;
  import gmb_tb_util_pkg::*;

  typedef virtual gmb_tb_if gmb_vif_t;

  typedef enum int {
    FaultNone,
    FaultMissingLast,
    FaultEarlyLast,
    FaultExtraTones,
    FaultWrongTag,
    FaultLostSymbol
  } gmb_fault_e;

  function automatic int sext(longint unsigned value, int width);
    longint unsigned sign = longint'(1) << (width - 1);
    longint unsigned field = value & ((longint'(1) << width) - 1);
    return int'(longint'(field ^ sign) - longint'(sign));
  endfunction

  // Cycle count and reset view, updated by the monitor at every rising edge
  class gmb_tb_state;
    longint cycle;
    bit     in_reset;
    int     edges_since_release;
    longint reset_count;
    longint release_cycle;

    function new();
      cycle = 0;
      in_reset = 1;
      edges_since_release = 0;
      reset_count = 0;
      release_cycle = 0;
    endfunction
  endclass

  // APB4 master
  class gmb_apb_master;
    gmb_vif_t    vif;
    gmb_tb_rng   rng;
    gmb_tb_state state;
    gmb_tb_regs  regs;
    bit          busy;
    int          table_cycles_max;

    function new(gmb_vif_t vif, gmb_tb_rng rng, gmb_tb_state state, gmb_tb_regs regs);
      this.vif = vif;
      this.rng = rng;
      this.state = state;
      this.regs = regs;
      busy = 0;
      table_cycles_max = 20;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Setup phase at the next falling edge, access phase one cycle later
    task automatic transfer(input bit write, input int addr, input int wdata, input bit [3:0] strb,
                            output int rdata, output bit slverr, input bit no_idle = 0);
      int waits;
      bit started_in_reset;
      while (busy) @(negedge vif.clk);
      busy = 1;
      // Without idle cycles the caller is at a falling edge and the setup phase starts now
      if (!no_idle) repeat (1 + rng.range(0, 1)) @(negedge vif.clk);
      started_in_reset = state.in_reset || !vif.rst_n;
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr[20:0];
      vif.pwdata = write ? wdata : rng.word();
      vif.pstrb = write ? strb : 4'b0000;
      vif.pprot = 3'(rng.range(0, 7));
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (vif.rst_n === 1'b1) waits++;
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      idle();
      busy = 0;
      if (started_in_reset) gmb_tb_cover::hit("apb_started_in_reset");
      if (regs.is_table(addr) && waits > 0) gmb_tb_cover::hit("apb_table_bubble_wait");
      if (!started_in_reset) begin
        if (!regs.is_table(addr) && waits != 0)
          gmb_tb_log::error($sformatf(
                            "APB register access to 0x%06x took %0d wait cycles", addr, waits));
        if (regs.is_table(addr) && waits + 1 > table_cycles_max)
          gmb_tb_log::error($sformatf("APB table access to 0x%06x took %0d wait cycles", addr, waits
                            ));
      end
    endtask

    task automatic write(input int addr, input int wdata, output bit slverr);
      int rdata;
      transfer(1, addr, wdata, 4'b1111, rdata, slverr);
    endtask

    task automatic read(input int addr, output int rdata, output bit slverr);
      transfer(0, addr, 0, 4'b0000, rdata, slverr);
    endtask

    // Write that must succeed or must be refused, as the specification says
    task automatic write_expect(input int addr, input int wdata, input bit refused,
                                input string what);
      bit slverr;
      write(addr, wdata, slverr);
      if (slverr !== refused)
        gmb_tb_log::error($sformatf(
                          "%s: write 0x%08x to 0x%06x got PSLVERR %0b, expected %0b",
                          what,
                          wdata,
                          addr,
                          slverr,
                          refused
                          ));
    endtask

    task automatic read_ok(input int addr, output int rdata);
      bit slverr;
      read(addr, rdata, slverr);
      if (slverr) gmb_tb_log::error($sformatf("read of 0x%06x refused", addr));
    endtask
  endclass

  // AFE: per-line beat schedulers that follow the VCXO model, muxed onto one port
  class gmb_afe_driver;
    gmb_vif_t    vif;
    gmb_tb_rng   rng;
    gmb_tb_state state;
    gmb_tb_build build;

    bit          running          [4];
    bit          urgent           [4];
    longint      period_q16       [4];
    longint      next_due_q16     [4];
    longint      last_taken       [4];
    int          queue_s0         [4] [$];
    int          queue_s1         [4] [$];
    longint      queue_due        [4] [$];
    bit          presented;
    int          presented_line;
    bit          quiescent;
    longint      refused_cycles;

    // Two beats of one line are never closer than this at the port, unless a test breaks the
    // contract on purpose with a forced period
    int          min_spacing;
    longint      forced_period_q16[4];

    // Lines fed by the periodic training source instead of the channel
    bit          training_source  [4];

    // Lines fed by the tracking source, sampled at the times the VCXO model sets
    bit          track_source     [4];

    function new(gmb_vif_t vif, gmb_tb_rng rng, gmb_tb_state state, gmb_tb_build build);
      this.vif = vif;
      this.rng = rng;
      this.state = state;
      this.build = build;
      refused_cycles = 0;
      presented = 0;
      presented_line = 0;
      quiescent = 0;
      min_spacing = 10;
      for (int line = 0; line < 4; line++) begin
        running[line] = 0;
        urgent[line] = 0;
        period_q16[line] = 11 * 65536;
        forced_period_q16[line] = 0;
        training_source[line] = 0;
        track_source[line] = 0;
        next_due_q16[line] = 0;
        last_taken[line] = -min_spacing;
      end
    endfunction

    function void update_period(int line);
      period_q16[line] = gmb_vcxo_period_q16(line, build.log2n_max, build.samples_per_beat);
      if (forced_period_q16[line] != 0) period_q16[line] = forced_period_q16[line];
    endfunction

    // Traffic resumes after a quiescent point
    function void leave_quiescent();
      if (quiescent) gmb_m_quiescent(0);
      quiescent = 0;
    endfunction

    // Start a line's beats, its first beat due within a period
    function void start(int line, bit random_phase = 1);
      leave_quiescent();
      update_period(line);
      next_due_q16[line] = (state.cycle + 1) * 65536;
      if (random_phase) next_due_q16[line] += rng.range(0, int'(period_q16[line]));
      running[line] = 1;
    endfunction

    // First beat presented in the cycle after the current one
    function void start_now(int line);
      leave_quiescent();
      update_period(line);
      next_due_q16[line] = state.cycle * 65536;
      running[line] = 1;
      urgent[line] = 1;
    endfunction

    function void stop(int line);
      running[line] = 0;
    endfunction

    function int next_sample(int line);
      if (track_source[line]) return gmb_trs_next_sample(line);
      return training_source[line] ? gmb_trn_next_sample(line) : gmb_ch_next_sample(line);
    endfunction

    function int pending_of(int line);
      return queue_s0[line].size();
    endfunction

    function bit idle();
      for (int line = 0; line < 4; line++) if (queue_s0[line].size() != 0) return 0;
      return vif.s_afe_tvalid !== 1'b1;
    endfunction

    // Line whose beat goes next: a line started by a command first, then the oldest beat
    function int pick();
      int best = -1;
      for (int line = 0; line < build.num_lines; line++) begin
        if (queue_s0[line].size() == 0) continue;
        if (state.cycle + 1 - last_taken[line] < min_spacing) continue;
        if (urgent[line]) return line;
        if (best < 0 || queue_due[line][0] < queue_due[best][0]) best = line;
      end
      return best;
    endfunction

    task run();
      vif.s_afe_tvalid = 0;
      vif.s_afe_tdata = '0;
      vif.s_afe_tid = '0;
      forever begin
        int line;
        @(posedge vif.clk);
        if (vif.s_afe_tvalid === 1'b1 && vif.s_afe_tready === 1'b1) begin
          void'(queue_s0[presented_line].pop_front());
          void'(queue_s1[presented_line].pop_front());
          void'(queue_due[presented_line].pop_front());
          last_taken[presented_line] = state.cycle;
          urgent[presented_line] = 0;
          presented = 0;
        end else if (vif.s_afe_tvalid === 1'b1 && !state.in_reset) begin
          refused_cycles++;
        end
        @(negedge vif.clk);

        // The input FIFO leaves reset empty, so spacing starts afresh
        if (state.in_reset)
          for (int source = 0; source < 4; source++) last_taken[source] = -min_spacing;

        // Beats due by this cycle
        for (int source = 0; source < build.num_lines; source++) begin
          if (!running[source]) continue;
          while (next_due_q16[source] <= state.cycle * 65536) begin
            queue_s0[source].push_back(next_sample(source));
            queue_s1[source].push_back((build.samples_per_beat > 1) ? next_sample(source) : 0);
            queue_due[source].push_back(next_due_q16[source]);
            next_due_q16[source] += period_q16[source];
          end
        end

        // A presented beat holds until it is taken
        if (presented) continue;
        line = pick();
        if (line >= 0) begin
          presented = 1;
          presented_line = line;
          vif.s_afe_tvalid = 1;
          vif.s_afe_tid = 2'(line);
          vif.s_afe_tdata = {16'(queue_s1[line][0]), 16'(queue_s0[line][0])};
        end else begin
          vif.s_afe_tvalid = 0;
          vif.s_afe_tdata = 32'(rng.word());
          vif.s_afe_tid = 2'(rng.range(0, 3));
        end
      end
    endtask
  endclass

  // One symbol in the FFT engine
  class gmb_fft_item;
    int     line;
    int     tag;
    int     log2n;
    longint due;
    int     re    [];
    int     im    [];
  endclass

  // FFT engine: takes whole symbols on m_fft, returns their tones on s_fft in order
  class gmb_fft_engine;
    gmb_vif_t    vif;
    gmb_tb_rng   rng;
    gmb_tb_state state;

    int          ready_percent;
    int          valid_percent;
    int          latency_min;
    int          latency_max;
    longint      stall_from;
    longint      stall_until;

    // Assembly of the symbol on m_fft
    int          samples         [  ModelNMax];
    int          count;
    int          open_line;
    int          open_tuser;
    bit          open;

    gmb_fft_item waiting         [          $];
    gmb_fft_item last_data       [          4];
    longint      last_due;
    int          returned;
    gmb_fault_e  fault_plan[int];
    int          faults_done     [gmb_fault_e];

    // Beats on their way out on s_fft
    int          beat_re         [          $];
    int          beat_im         [          $];
    int          beat_tid        [          $];
    int          beat_tuser      [          $];
    bit          beat_last       [          $];
    int          re_buffer       [ModelNMax/2];
    int          im_buffer       [ModelNMax/2];

    function new(gmb_vif_t vif, gmb_tb_rng rng, gmb_tb_state state);
      this.vif = vif;
      this.rng = rng;
      this.state = state;
      ready_percent = 90;
      valid_percent = 90;
      latency_min = 20;
      latency_max = 300;
      stall_from = 0;
      stall_until = 0;
      flush();
    endfunction

    function void flush();
      open  = 0;
      count = 0;
      waiting.delete();
      beat_re.delete();
      beat_im.delete();
      beat_tid.delete();
      beat_tuser.delete();
      beat_last.delete();
      last_due = 0;
      returned = 0;
    endfunction

    function bit idle();
      return !open && waiting.size() == 0 && beat_re.size() == 0;
    endfunction

    // Every m_fft transfer, from the monitor
    function void take_beat(int line, int tuser, int d0, int d1, bit last);
      int log2n = tuser & 32'h1f;
      int n = 1 << log2n;
      if (!open) begin
        open = 1;
        count = 0;
        open_line = line;
        open_tuser = tuser;
      end else if (line != open_line || tuser != open_tuser) begin
        gmb_tb_log::error($sformatf(
                          "m_fft: TID/TUSER changed inside a symbol (%0d/0x%07x to %0d/0x%07x)",
                          open_line,
                          open_tuser,
                          line,
                          tuser
                          ));
      end
      if (log2n < 9 || log2n > 14) begin
        gmb_tb_log::error($sformatf("m_fft: log2 N %0d out of range", log2n));
        n = 512;
      end
      if (count + 2 <= n) begin
        samples[count]   = d0;
        samples[count+1] = d1;
      end
      count += 2;
      if (!last) return;
      open = 0;
      if (count != n) begin
        gmb_tb_log::error($sformatf(
                          "m_fft: symbol of line %0d tag 0x%06x has %0d samples, N = %0d",
                          line,
                          tuser >> 5,
                          count,
                          n
                          ));
        return;
      end
      enqueue(line, tuser >> 5, log2n);
    endfunction

    function void enqueue(int line, int tag, int log2n);
      gmb_fft_item item = new();
      int n = 1 << log2n;
      item.line  = line;
      item.tag   = tag;
      item.log2n = log2n;
      for (int index = n; index < ModelNMax; index++) samples[index] = 0;
      gmb_fft_symbol(log2n, samples, re_buffer, im_buffer);
      item.re = new[n / 2];
      item.im = new[n / 2];
      for (int tone = 0; tone < n / 2; tone++) begin
        item.re[tone] = re_buffer[tone];
        item.im[tone] = im_buffer[tone];
      end
      if (((tag >> 20) & 1) == 0) last_data[line] = item;
      item.due = state.cycle + rng.range(latency_min, latency_max);
      if (item.due < last_due) item.due = last_due;
      last_due = item.due;
      waiting.push_back(item);
    endfunction

    function void push_beat(int line, int tag, int re, int im, bit last);
      beat_tid.push_back(line);
      beat_tuser.push_back(tag);
      beat_re.push_back(re);
      beat_im.push_back(im);
      beat_last.push_back(last);
    endfunction

    // Turn a due symbol into beats, with its planned fault
    function void release_symbol(gmb_fft_item item);
      int half = item.re.size();
      int tones = half;
      int tag = item.tag;
      bit mark_last = 1;
      gmb_fault_e fault = FaultNone;
      if (fault_plan.exists(returned)) fault = fault_plan[returned];
      returned++;
      case (fault)
        FaultMissingLast: mark_last = 0;
        FaultEarlyLast: tones = rng.range(1, half - 1);
        FaultExtraTones: tones = half + rng.range(1, 8);
        FaultWrongTag: tag = tag ^ 32'h8000;
        FaultLostSymbol: tones = 0;
        default: ;
      endcase
      if (fault != FaultNone) begin
        gmb_tb_cover::hit($sformatf("fft_fault_%s", fault.name()));
        if (faults_done.exists(fault)) faults_done[fault]++;
        else faults_done[fault] = 1;
        gmb_tb_log::note($sformatf(
                         "FFT engine: %s on line %0d tag 0x%06x (%0d of %0d tones)",
                         fault.name(),
                         item.line,
                         item.tag,
                         tones,
                         half
                         ));
      end
      for (int tone = 0; tone < tones; tone++) begin
        int re = (tone < half) ? item.re[tone] : rng.word();
        int im = (tone < half) ? item.im[tone] : rng.word();
        push_beat(item.line, tag, re, im, mark_last && tone == tones - 1);
      end
    endfunction

    function bit stalled();
      return state.cycle >= stall_from && state.cycle < stall_until;
    endfunction

    task run();
      vif.m_fft_tready = 0;
      vif.s_fft_tvalid = 0;
      vif.s_fft_tdata = '0;
      vif.s_fft_tid = '0;
      vif.s_fft_tuser = '0;
      vif.s_fft_tlast = 0;
      forever begin
        bit taken;
        @(posedge vif.clk);
        taken = vif.s_fft_tvalid === 1'b1 && vif.s_fft_tready === 1'b1;
        if (taken) begin
          void'(beat_re.pop_front());
          void'(beat_im.pop_front());
          void'(beat_tid.pop_front());
          void'(beat_tuser.pop_front());
          void'(beat_last.pop_front());
        end
        @(negedge vif.clk);
        if (state.in_reset) begin
          vif.m_fft_tready = rng.chance(50);
          vif.s_fft_tvalid = 0;
          continue;
        end

        vif.m_fft_tready = !stalled() && rng.chance(ready_percent);

        while (waiting.size() != 0 && waiting[0].due <= state.cycle)
        release_symbol(waiting.pop_front());

        // Hold the presented beat until it is taken
        if (vif.s_fft_tvalid === 1'b1 && !taken) continue;
        if (beat_re.size() != 0 && rng.chance(valid_percent)) begin
          vif.s_fft_tvalid = 1;
          vif.s_fft_tdata = {beat_im[0], beat_re[0]};
          vif.s_fft_tid = 2'(beat_tid[0]);
          vif.s_fft_tuser = 21'(beat_tuser[0]);
          vif.s_fft_tlast = beat_last[0];
        end else begin
          vif.s_fft_tvalid = 0;
          vif.s_fft_tdata = {rng.word(), rng.word()};
          vif.s_fft_tid = 2'(rng.range(0, 3));
          vif.s_fft_tuser = 21'(rng.word());
          vif.s_fft_tlast = rng.chance(50);
        end
      end
    endtask
  endclass

  // Demapper: takes equalized tones with random backpressure
  class gmb_dmp_sink;
    gmb_vif_t    vif;
    gmb_tb_rng   rng;
    gmb_tb_state state;
    int          ready_percent;
    longint      stall_from;
    longint      stall_until;

    function new(gmb_vif_t vif, gmb_tb_rng rng, gmb_tb_state state);
      this.vif = vif;
      this.rng = rng;
      this.state = state;
      ready_percent = 85;
      stall_from = 0;
      stall_until = 0;
    endfunction

    task run();
      vif.m_dmp_tready = 0;
      forever begin
        @(negedge vif.clk);
        if (state.cycle >= stall_from && state.cycle < stall_until) vif.m_dmp_tready = 0;
        else vif.m_dmp_tready = rng.chance(ready_percent);
      end
    endtask
  endclass

  // Hook for tests that look at demapper beats with their symbol's sequence number
  class gmb_dmp_observer;
    virtual function void beat(int line, int seq, int tuser, int zr, int zi, int er, int ei);
    endfunction
  endclass

  // Port monitor: samples every port at the rising edge, in one fixed order, and feeds the model
  class gmb_tb_monitor;
    gmb_vif_t               vif;
    gmb_tb_state            state;
    gmb_tb_build            build;
    gmb_fft_engine          fft;
    gmb_afe_driver          afe;

    bit                     seen_reset;
    bit                     first_reset_edge;
    int                     model_errors;
    int                     start_line_after_write;
    int                     start_after_address;

    // Transfer counts
    longint                 afe_beats              [4];
    longint                 apb_transfers;
    int                     fft_symbols            [4];
    int                     fft_ref_symbols        [4];
    longint                 fft_beats;
    longint                 ret_beats;
    int                     dmp_symbols            [4];
    int                     dmp_short_symbols;
    longint                 dmp_beats              [4];
    longint                 first_cycle_afe;
    longint                 first_cycle_apb;
    longint                 first_cycle_line       [4];
    gmb_dmp_observer        observers              [$];

    // Stream protocol state
    bit                     fft_held;
    logic            [76:0] fft_payload;
    bit                     fft_in_symbol;
    bit                     dmp_held;
    logic            [92:0] dmp_payload;
    bit                     dmp_in_symbol;
    int                     dmp_line;
    int                     dmp_next_tone;
    logic            [15:0] vcxo_previous          [4];

    // Decisions against the transmitted points
    bit                     decision_check         [4];
    bit                     decision_training      [4];
    bit                     decision_track         [4];
    int                     decision_seq_base      [4];
    int                     fft_data_seq           [4] [$];
    int                     dmp_seq;
    longint                 decisions;
    longint                 decision_errors;
    longint                 line_decisions         [4];

    function new(gmb_vif_t vif, gmb_tb_state state, gmb_tb_build build, gmb_fft_engine fft,
                 gmb_afe_driver afe);
      this.vif = vif;
      this.state = state;
      this.build = build;
      this.fft = fft;
      this.afe = afe;
      seen_reset = 0;
      first_reset_edge = 1;
      model_errors = 0;
      start_line_after_write = -1;
      start_after_address = 0;
      apb_transfers = 0;
      fft_beats = 0;
      ret_beats = 0;
      dmp_short_symbols = 0;
      decisions = 0;
      decision_errors = 0;
      first_cycle_afe = -1;
      first_cycle_apb = -1;
      for (int line = 0; line < 4; line++) begin
        afe_beats[line] = 0;
        fft_symbols[line] = 0;
        fft_ref_symbols[line] = 0;
        dmp_symbols[line] = 0;
        dmp_beats[line] = 0;
        decision_check[line] = 0;
        decision_training[line] = 0;
        decision_track[line] = 0;
        decision_seq_base[line] = 0;
        line_decisions[line] = 0;
        first_cycle_line[line] = -1;
      end
      clear_streams();
    endfunction

    function void clear_streams();
      fft_held = 0;
      fft_in_symbol = 0;
      dmp_held = 0;
      dmp_in_symbol = 0;
      dmp_next_tone = 0;
      for (int line = 0; line < 4; line++) begin
        fft_data_seq[line].delete();
        vcxo_previous[line] = '0;
      end
    endfunction

    function void model_result(int mismatches, string where);
      if (mismatches != 0) begin
        model_errors += mismatches;
        gmb_tb_log::error($sformatf("model reports %0d mismatch(es) on %s", mismatches, where));
      end
    endfunction

    // Outputs of a block in reset
    function void check_reset_outputs();
      if (vif.s_afe_tready !== 1'b0) gmb_tb_log::error("s_afe_tready not low in reset");
      if (vif.s_fft_tready !== 1'b0) gmb_tb_log::error("s_fft_tready not low in reset");
      if (vif.pready !== 1'b0) gmb_tb_log::error("pready not low in reset");
      if (vif.m_fft_tvalid !== 1'b0) gmb_tb_log::error("m_fft_tvalid not low in reset");
      if (vif.m_dmp_tvalid !== 1'b0) gmb_tb_log::error("m_dmp_tvalid not low in reset");
      if (vif.irq !== 1'b0) gmb_tb_log::error("irq not low in reset");
      if (vif.vcxo_update !== '0) gmb_tb_log::error("vcxo_update not low in reset");
    endfunction

    function void sample_reset();
      if (vif.rst_n !== 1'b1) begin
        if (!state.in_reset || !seen_reset) begin
          gmb_m_reset();
          fft.flush();
          clear_streams();
          state.reset_count++;
          if (state.reset_count > 1) gmb_tb_cover::hit("global_reset_in_traffic");
          first_cycle_afe = -1;
          first_cycle_apb = -1;
        end
        seen_reset = 1;
        state.in_reset = 1;
        state.edges_since_release = 0;
      end else if (state.in_reset && seen_reset) begin
        state.edges_since_release++;
        if (state.edges_since_release > 2) begin
          state.in_reset = 0;
          state.release_cycle = state.cycle;
        end
      end
      // At power-on a reset net may start at its asserted value and get no falling edge, so its
      // flops clear only at the first clock edge. Outputs are judged from the second edge on.
      if (state.in_reset && seen_reset && !(state.reset_count == 1 && first_reset_edge))
        check_reset_outputs();
      first_reset_edge = 0;
    endfunction

    function void sample_afe();
      int line;
      if (vif.s_afe_tready !== 1'b1 || vif.s_afe_tvalid !== 1'b1) return;
      line = build.line_card ? int'(vif.s_afe_tid) : 0;
      gmb_m_afe_beat(line, sext(vif.s_afe_tdata[15:0], 16), build.samples_per_beat > 1 ? sext(
                     vif.s_afe_tdata[31:16], 16) : 0);
      afe_beats[line]++;
      if (first_cycle_afe < 0) first_cycle_afe = state.cycle;
      if (first_cycle_line[line] < 0) first_cycle_line[line] = state.cycle;
    endfunction

    function void sample_apb();
      if (vif.psel !== 1'b1 || vif.penable !== 1'b1 || vif.pready !== 1'b1) return;
      model_result(gmb_m_apb(
                   int'(vif.pwrite),
                   int'(vif.paddr),
                   int'(vif.pwdata),
                   int'(vif.pstrb),
                   int'(vif.prdata),
                   int'(vif.pslverr)
                   ), $sformatf("APB %s 0x%06x", vif.pwrite ? "write" : "read", vif.paddr));
      apb_transfers++;
      if (vif.pslverr === 1'b1) gmb_tb_cover::hit("apb_pslverr");
      if (first_cycle_apb < 0) first_cycle_apb = state.cycle;
      if (start_line_after_write >= 0 && vif.pwrite === 1'b1 &&
          int'(vif.paddr) == start_after_address) begin
        afe.start_now(start_line_after_write);
        start_line_after_write = -1;
      end
    endfunction

    function void sample_fft_out();
      logic [76:0] payload = {vif.m_fft_tdata, vif.m_fft_tid, vif.m_fft_tuser, vif.m_fft_tlast};
      int line = int'(vif.m_fft_tid);
      int tuser = int'(vif.m_fft_tuser);
      if (fft_held && (vif.m_fft_tvalid !== 1'b1 || payload !== fft_payload))
        gmb_tb_log::error("m_fft: TVALID dropped or payload changed before the transfer");
      fft_held = vif.m_fft_tvalid === 1'b1 && vif.m_fft_tready !== 1'b1;
      if (fft_held) gmb_tb_cover::hit("m_fft_backpressure");
      fft_payload = payload;
      if (vif.m_fft_tvalid !== 1'b1 || vif.m_fft_tready !== 1'b1) return;
      if ($isunknown(payload)) gmb_tb_log::error("m_fft: unknown bits in a transfer");
      fft_beats++;
      if (!fft_in_symbol && ((tuser >> 25) & 1) == 0)
        fft_data_seq[line].push_back((tuser >> 5) & 32'hffff);
      fft_in_symbol = vif.m_fft_tlast !== 1'b1;
      model_result(gmb_m_fft_out_beat(
                   line,
                   tuser,
                   sext(
                       vif.m_fft_tdata[23:0], 24
                   ),
                   sext(
                       vif.m_fft_tdata[47:24], 24
                   ),
                   int'(vif.m_fft_tlast)
                   ), $sformatf("m_fft line %0d tag 0x%06x", line, tuser >> 5));
      fft.take_beat(line, tuser, sext(vif.m_fft_tdata[23:0], 24), sext(vif.m_fft_tdata[47:24], 24),
                    vif.m_fft_tlast);
      if (vif.m_fft_tlast === 1'b1) begin
        if ((tuser >> 25) & 1) fft_ref_symbols[line]++;
        else fft_symbols[line]++;
        gmb_tb_cover::hit($sformatf(
                          "m_fft_%s_log2n_%0d", ((tuser >> 25) & 1) ? "ref" : "data", tuser & 31));
      end
    endfunction

    function void sample_fft_return();
      if (vif.s_fft_tvalid === 1'b1 && vif.s_fft_tready !== 1'b1)
        gmb_tb_cover::hit("s_fft_backpressure");
      if (vif.s_fft_tvalid === 1'b1) gmb_m_fft_ret_wait(int'(vif.s_fft_tid), int'(vif.s_fft_tuser));
      if (vif.s_fft_tvalid !== 1'b1 || vif.s_fft_tready !== 1'b1) return;
      gmb_m_fft_ret_beat(int'(vif.s_fft_tid), int'(vif.s_fft_tuser), int'(vif.s_fft_tdata[31:0]),
                         int'(vif.s_fft_tdata[63:32]), int'(vif.s_fft_tlast));
      ret_beats++;
    endfunction

    function void check_decision(int line, int tone, int bits, int zr, int zi, int er, int ei);
      int tx_re;
      int tx_im;
      int dr;
      int di;
      if (!decision_check[line] || bits == 0) return;
      if (er == 32767 || er == -32768 || ei == 32767 || ei == -32768) return;
      dr = (zr - er) / 1024;
      di = (zi - ei) / 1024;
      if (decision_track[line])
        void'(gmb_trs_tx_point(line, dmp_seq - decision_seq_base[line], tone, tx_re, tx_im));
      else if (decision_training[line])
        void'(gmb_trn_tx_point(line, dmp_seq - decision_seq_base[line], tone, tx_re, tx_im));
      else void'(gmb_ch_tx_point(line, dmp_seq - decision_seq_base[line], tone, tx_re, tx_im));
      decisions++;
      line_decisions[line]++;
      gmb_tb_cover::hit("decision_against_transmitter");
      if (dr != tx_re || di != tx_im) begin
        decision_errors++;
        if (decision_errors <= 10)
          gmb_tb_log::note($sformatf(
                           "decision line %0d seq %0d tone %0d: (%0d,%0d), transmitted (%0d,%0d)",
                           line,
                           dmp_seq,
                           tone,
                           dr,
                           di,
                           tx_re,
                           tx_im
                           ));
      end
    endfunction

    function void sample_dmp();
      logic [92:0] payload = {vif.m_dmp_tdata, vif.m_dmp_tid, vif.m_dmp_tuser, vif.m_dmp_tlast};
      int line = int'(vif.m_dmp_tid);
      int tuser = int'(vif.m_dmp_tuser);
      int bits = tuser & 32'hf;
      bit flag = (tuser >> 4) & 1;
      int tone = (tuser >> 5) & 32'h1fff;
      int zr = sext(vif.m_dmp_tdata[19:0], 20);
      int zi = sext(vif.m_dmp_tdata[39:20], 20);
      int er = sext(vif.m_dmp_tdata[55:40], 16);
      int ei = sext(vif.m_dmp_tdata[71:56], 16);
      if (dmp_held && (vif.m_dmp_tvalid !== 1'b1 || payload !== dmp_payload))
        gmb_tb_log::error("m_dmp: TVALID dropped or payload changed before the transfer");
      dmp_held = vif.m_dmp_tvalid === 1'b1 && vif.m_dmp_tready !== 1'b1;
      if (dmp_held) gmb_tb_cover::hit("m_dmp_backpressure");
      dmp_payload = payload;
      if (vif.m_dmp_tvalid !== 1'b1 || vif.m_dmp_tready !== 1'b1) return;
      if ($isunknown(payload)) gmb_tb_log::error("m_dmp: unknown bits in a transfer");

      // Tones of one symbol leave in order from tone 0
      if (!dmp_in_symbol) begin
        dmp_line = line;
        dmp_next_tone = 0;
        dmp_seq = -1;
        if (fft_data_seq[line].size() != 0) dmp_seq = fft_data_seq[line].pop_front();
      end
      if (line != dmp_line)
        gmb_tb_log::error($sformatf(
                          "m_dmp: TID changed inside a symbol (%0d to %0d)", dmp_line, line));
      if (tone != dmp_next_tone)
        gmb_tb_log::error(
            $sformatf("m_dmp: line %0d tone %0d where tone %0d was due", line, tone, dmp_next_tone
            ));
      dmp_next_tone = tone + 1;
      dmp_in_symbol = vif.m_dmp_tlast !== 1'b1;
      dmp_beats[line]++;
      gmb_tb_cover::hit($sformatf("m_dmp_bits_%0d", bits));
      if (vif.m_dmp_tlast === 1'b1) begin
        dmp_symbols[line]++;
        if (flag) begin
          dmp_short_symbols++;
          gmb_tb_cover::hit("m_dmp_error_flag");
        end
      end

      model_result(gmb_m_dmp_beat(line, tuser, zr, zi, er, ei, int'(vif.m_dmp_tlast)), $sformatf(
                   "m_dmp line %0d tone %0d", line, tone));
      if (!flag && dmp_seq >= 0) check_decision(line, tone, bits, zr, zi, er, ei);
      foreach (observers[index]) observers[index].beat(line, dmp_seq, tuser, zr, zi, er, ei);
    endfunction

    function void sample_vcxo();
      for (int line = 0; line < build.num_lines; line++) begin
        logic [15:0] word = vif.vcxo_word[line];
        if (word !== vcxo_previous[line] && vif.vcxo_update[line] !== 1'b1 &&
            state.cycle > state.release_cycle + 1)
          gmb_tb_log::error($sformatf("vcxo_word of line %0d changed without vcxo_update", line));
        if (vif.vcxo_update[line] === 1'b1) begin
          gmb_tb_cover::hit("vcxo_update");
          model_result(gmb_m_vcxo(line, int'(word)), $sformatf("vcxo_word line %0d", line));
          gmb_vcxo_word(line, sext(word, 16));
          afe.update_period(line);
        end
        vcxo_previous[line] = word;
      end
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        state.cycle++;
        sample_reset();
        if (state.in_reset) continue;
        sample_afe();
        sample_apb();
        sample_fft_out();
        sample_fft_return();
        sample_dmp();
        sample_vcxo();
        if (vif.irq === 1'b1) gmb_tb_cover::hit("irq_high");
      end
    endtask
  endclass

endpackage
