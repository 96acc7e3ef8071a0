// Port agents of the vectoring block: stream sources, ready drivers, APB master and the monitor

package gmb_vec_tb_agents_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_vec_tb_util_pkg::*;

  typedef virtual gmb_vec_tb_if gmb_vec_vif_t;

  // Stream ports
  localparam int PortUs = 0;
  localparam int PortDs = 1;
  localparam int PortErr = 2;

  // Reset cycles after the release before the ports may take a transfer
  localparam int ReleaseEdges = 2;

  // Cycle count and reset view, updated by the monitor at every rising edge
  class gmb_vec_state;
    longint cycle;
    bit     in_reset;
    int     edges_since_release;
    longint reset_count;

    function new();
      cycle = 0;
      in_reset = 1;
      edges_since_release = 0;
      reset_count = 0;
    endfunction

    // Rising edge k of clk is at 1,286 + 2,573 k ps. Between edges this gives the next edge.
    function longint now();
      return longint'(($time + 1000) / 2573);
    endfunction

    function bit ports_live();
      return !in_reset && edges_since_release > ReleaseEdges;
    endfunction
  endclass

  // One transfer of a stream
  typedef struct {
    longint unsigned data;
    int              id;
    int              user;
    bit              last;
  } gmb_vec_beat_t;

  // One symbol as seen at a port. Outputs also keep the cycle each tone was sent and the
  // cycles their first and last tones were first shown.
  class gmb_vec_symbol;
    int              line;
    int              user;
    longint unsigned data        [$];
    longint          sent        [$];
    longint          first_cycle;
    longint          last_cycle;
    longint          start_seen;
    longint          last_shown;

    function new(int line = 0, int user = 0);
      this.line   = line;
      this.user   = user;
      first_cycle = 0;
      last_cycle  = 0;
      start_seen  = 0;
      last_shown  = 0;
    endfunction

    function int tones();
      return data.size();
    endfunction
  endclass

  // Callbacks the monitor and APB master hand their observations to
  virtual class gmb_vec_observer;
    pure virtual function void input_symbol(int dir, gmb_vec_symbol symbol);
    pure virtual function void err_sample(gmb_vec_beat_t beat, longint cycle);
    pure virtual function void output_start(int dir, int line, int user, longint cycle);
    pure virtual function void output_symbol(int dir, gmb_vec_symbol symbol);
    pure virtual function void apb_done(bit write, int addr, int wdata, int strb, int rdata,
                                        bit slverr, longint setup_cycle, longint done_cycle);
    pure virtual function void reset_seen(longint cycle);
    pure virtual function void reset_done(longint cycle);
    pure virtual function void input_stall(int dir, longint cycle, int line, int user,
                                           longint first_cycle, int tones_taken, int out_sent,
                                           longint out_last_shown);
    pure virtual function void input_stall_end(int dir, longint cycle);
    pure virtual function void irq_seen(longint cycle, bit value);
  endclass

  // Stream source with random bursts and gaps
  class gmb_vec_source;
    gmb_vec_vif_t  vif;
    gmb_vec_rng    rng;
    gmb_vec_state  state;
    int            port;
    gmb_vec_beat_t beats       [$];

    // Bursts of 1 to burst_max beats, then gaps of 0 to gap_max cycles with gap_percent chance
    int            burst_max;
    int            gap_max;
    int            gap_percent;
    bit            hold;
    bit            presenting;
    int            burst_left;
    int            gap_left;
    longint        accepted;

    function new(gmb_vec_vif_t vif, gmb_vec_rng rng, gmb_vec_state state, int port);
      this.vif = vif;
      this.rng = rng;
      this.state = state;
      this.port = port;
      burst_max = 16;
      gap_max = 4;
      gap_percent = 30;
      hold = 0;
      presenting = 0;
      burst_left = 0;
      gap_left = 0;
      accepted = 0;
    endfunction

    function void sustained();
      burst_max   = 16;
      gap_percent = 0;
    endfunction

    function void push_symbol(int line, int user, longint unsigned data[$]);
      gmb_vec_beat_t beat;
      foreach (data[index]) begin
        beat.data = data[index];
        beat.id   = line;
        beat.user = user;
        beat.last = index == data.size() - 1;
        beats.push_back(beat);
      end
    endfunction

    function void push_beat(gmb_vec_beat_t beat);
      beats.push_back(beat);
    endfunction

    function bit idle();
      return beats.size() == 0 && !presenting;
    endfunction

    // Drop what is queued behind the symbol being sent, which still ends with its TLAST
    function void clear();
      int keep;
      keep = 0;
      if (presenting || (beats.size() > 0 && port != PortErr)) begin
        keep = beats.size();
        foreach (beats[index])
        if (beats[index].last) begin
          keep = index + 1;
          break;
        end
      end
      while (beats.size() > keep) void'(beats.pop_back());
    endfunction

    function void drive(bit valid, gmb_vec_beat_t beat);
      case (port)
        PortUs: begin
          vif.s_us_tvalid = valid;
          vif.s_us_tdata = valid ? beat.data : 'x;
          vif.s_us_tid = valid ? 2'(beat.id) : 'x;
          vif.s_us_tuser = valid ? 21'(beat.user) : 'x;
          vif.s_us_tlast = valid ? beat.last : 'x;
        end
        PortDs: begin
          vif.s_ds_tvalid = valid;
          vif.s_ds_tdata = valid ? 32'(beat.data) : 'x;
          vif.s_ds_tid = valid ? 2'(beat.id) : 'x;
          vif.s_ds_tuser = valid ? 16'(beat.user) : 'x;
          vif.s_ds_tlast = valid ? beat.last : 'x;
        end
        default: begin
          vif.s_err_tvalid = valid;
          vif.s_err_tdata = valid ? 32'(beat.data) : 'x;
          vif.s_err_tid = valid ? 2'(beat.id) : 'x;
          vif.s_err_tuser = valid ? 28'(beat.user) : 'x;
          vif.s_err_tlast = valid ? beat.last : 'x;
        end
      endcase
    endfunction

    function bit ready();
      case (port)
        PortUs:  return vif.s_us_tready === 1'b1;
        PortDs:  return vif.s_ds_tready === 1'b1;
        default: return vif.s_err_tready === 1'b1;
      endcase
    endfunction

    function bit valid_driven();
      case (port)
        PortUs:  return vif.s_us_tvalid === 1'b1;
        PortDs:  return vif.s_ds_tvalid === 1'b1;
        default: return vif.s_err_tvalid === 1'b1;
      endcase
    endfunction

    task automatic run();
      gmb_vec_beat_t none;
      none = '{default: 0};
      drive(0, none);
      forever begin
        @(negedge vif.clk);
        if (!presenting && !hold && beats.size() > 0) begin
          if (gap_left > 0) gap_left--;
          else begin
            presenting = 1;
            if (burst_left == 0) burst_left = rng.range(1, burst_max);
          end
        end
        if (presenting) drive(1, beats[0]);
        else drive(0, none);
        @(posedge vif.clk);
        if (presenting && ready()) begin
          void'(beats.pop_front());
          presenting = 0;
          accepted++;
          burst_left--;
          if (burst_left <= 0) begin
            burst_left = 0;
            gap_left   = rng.chance(gap_percent) ? rng.range(1, gap_max) : 0;
          end
        end
      end
    endtask
  endclass

  // TREADY of one output: random backpressure, or stalls of a given length
  class gmb_vec_ready_driver;
    gmb_vec_vif_t vif;
    gmb_vec_rng   rng;
    int           port;
    int           ready_percent;
    int           stall_max;
    bit           force_low;
    int           stall_left;

    function new(gmb_vec_vif_t vif, gmb_vec_rng rng, int port);
      this.vif = vif;
      this.rng = rng;
      this.port = port;
      ready_percent = 70;
      stall_max = 8;
      force_low = 0;
      stall_left = 0;
    endfunction

    function void drive(bit value);
      if (port == PortUs) vif.m_us_tready = value;
      else vif.m_ds_tready = value;
    endfunction

    task automatic run();
      bit value;
      drive(0);
      forever begin
        @(negedge vif.clk);
        if (force_low) value = 0;
        else if (stall_left > 0) begin
          stall_left--;
          value = 0;
        end else if (ready_percent >= 100) value = 1;
        else if (rng.chance(ready_percent)) value = 1;
        else begin
          stall_left = rng.range(0, stall_max - 1);
          value = 0;
        end
        drive(value);
      end
    endtask
  endclass

  // APB4 master
  class gmb_vec_apb_master;
    gmb_vec_vif_t    vif;
    gmb_vec_rng      rng;
    gmb_vec_state    state;
    gmb_vec_observer observer;
    bit              busy;
    int              window_cycles_max;
    int              window_cycles_worst;
    bit              no_gaps;
    longint          last_setup_cycle;
    longint          last_done_cycle;

    function new(gmb_vec_vif_t vif, gmb_vec_rng rng, gmb_vec_state state);
      this.vif = vif;
      this.rng = rng;
      this.state = state;
      busy = 0;
      window_cycles_max = 64;
      window_cycles_worst = 0;
      no_gaps = 0;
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

    // Setup phase at a falling edge, access phase one cycle later. A poll has no idle cycles
    // and is not passed to the observer, because the test that polls judges it itself.
    task automatic transfer(input bit write, input int addr, input int wdata, input bit [3:0] strb,
                            output int rdata, output bit slverr, input bit poll = 0);
      int waits;
      longint setup_cycle;
      bit started_live;
      while (busy) @(negedge vif.clk);
      busy = 1;
      if (!no_gaps && !poll) repeat (rng.range(1, 2)) @(negedge vif.clk);
      else @(negedge vif.clk);
      started_live = state.ports_live();
      setup_cycle = state.now();
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = 16'(addr);
      vif.pwdata = write ? wdata : rng.word();
      vif.pstrb = strb;
      vif.pprot = 3'(rng.range(0, 7));
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > 4096) begin
          gmb_vec_log::error($sformatf("APB access to 0x%04x never completed", addr));
          break;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      if (!started_live) gmb_vec_cover::hit("apb_started_in_reset");
      if (is_window(addr)) begin
        if (waits + 2 > window_cycles_worst) window_cycles_worst = waits + 2;
        if (waits > 0) gmb_vec_cover::hit("apb_window_wait");
        gmb_vec_log::check(
            waits + 2 <= window_cycles_max, $sformatf(
            "APB window access to 0x%04x took %0d cycles from its setup phase", addr, waits + 2));
      end else if (started_live) begin
        gmb_vec_log::check(waits == 0, $sformatf(
                           "APB register access to 0x%04x took %0d wait cycles", addr, waits));
      end
      last_setup_cycle = setup_cycle;
      last_done_cycle  = state.now();
      if (observer != null && !poll)
        observer.apb_done(write, addr, wdata, strb, rdata, slverr, setup_cycle, state.now());
      @(negedge vif.clk);
      idle();
      busy = 0;
    endtask

    task automatic write(input int addr, input int wdata, output bit slverr);
      int rdata;
      transfer(1, addr, wdata, 4'b1111, rdata, slverr);
    endtask

    task automatic read(input int addr, output int rdata, output bit slverr);
      transfer(0, addr, 0, 4'b0000, rdata, slverr);
    endtask

    // A read in the next free cycles, with the cycle its access completed
    task automatic poll_read(input int addr, output int rdata, output longint done_cycle);
      bit slverr;
      transfer(0, addr, 0, 4'b0000, rdata, slverr, 1);
      done_cycle = last_done_cycle;
      if (slverr) gmb_vec_log::error($sformatf("APB poll of 0x%04x got PSLVERR", addr));
    endtask
  endclass

  // Stream monitor: every transfer of the five ports, handshake rules and the reset view
  class gmb_vec_monitor;
    gmb_vec_vif_t    vif;
    gmb_vec_state    state;
    gmb_vec_observer observer;
    gmb_vec_symbol   in_symbol        [2];
    gmb_vec_symbol   out_symbol       [2];
    longint          in_tones         [2];
    longint          out_tones        [2];
    longint          out_symbols      [2];
    longint          err_samples;
    longint          err_stall_cycles;

    // Input stalls in progress
    bit              in_stalled       [2];

    // Output handshake state of the previous edge
    bit              out_waiting      [2];
    longint          out_shown        [2];
    bit              out_started      [2];
    longint          out_last_shown   [2];
    longint unsigned out_data         [2];
    int              out_id           [2];
    int              out_user         [2];
    bit              out_last         [2];

    function new(gmb_vec_vif_t vif, gmb_vec_state state);
      this.vif = vif;
      this.state = state;
      err_samples = 0;
      err_stall_cycles = 0;
      for (int dir = 0; dir < 2; dir++) begin
        in_symbol[dir] = null;
        out_symbol[dir] = null;
        in_tones[dir] = 0;
        out_tones[dir] = 0;
        out_symbols[dir] = 0;
        out_waiting[dir] = 0;
        out_shown[dir] = 0;
        out_started[dir] = 0;
        out_last_shown[dir] = 0;
        in_stalled[dir] = 0;
      end
    endfunction

    function void forget_partial();
      for (int dir = 0; dir < 2; dir++) begin
        in_symbol[dir]      = null;
        out_symbol[dir]     = null;
        out_waiting[dir]    = 0;
        out_started[dir]    = 0;
        out_last_shown[dir] = 0;
      end
    endfunction

    // First cycle of every run in which an input holds TVALID with TREADY low, with the
    // progress of the output of the same direction up to the edge before, and the cycle after
    function void watch_stall(int dir, bit valid, bit ready, int id, int user);
      bit stalled;
      int out_sent;
      stalled  = valid && !ready;
      out_sent = out_symbol[dir] == null ? 0 : out_symbol[dir].tones();
      if (stalled && !in_stalled[dir] && observer != null) begin
        if (in_symbol[dir] == null)
          observer.input_stall(dir, state.now(), id, user, state.now(), 0, out_sent,
                               out_last_shown[dir]);
        else
          observer.input_stall(dir, state.now(), in_symbol[dir].line, in_symbol[dir].user,
                               in_symbol[dir].first_cycle, in_symbol[dir].tones(), out_sent,
                               out_last_shown[dir]);
      end

      // A stall that goes on is judged again at each new head, so the model needs its end
      if (!stalled && in_stalled[dir] && observer != null)
        observer.input_stall_end(dir, state.now());
      in_stalled[dir] = stalled;
    endfunction

    function void take_input(int dir, longint unsigned data, int id, int user, bit last);
      if (in_symbol[dir] == null) begin
        in_symbol[dir] = new(id, user);
        in_symbol[dir].first_cycle = state.now();
      end else if (in_symbol[dir].line != id || in_symbol[dir].user != user) begin
        gmb_vec_log::error($sformatf("%s input changed TID or TUSER inside a symbol", dir_name(dir)
                           ));
      end
      in_symbol[dir].data.push_back(data);
      in_tones[dir]++;
      if (last) begin
        in_symbol[dir].last_cycle = state.now();
        if (observer != null) observer.input_symbol(dir, in_symbol[dir]);
        in_symbol[dir] = null;
      end
    endfunction

    // A symbol starts when its first tone is shown, taken or not
    function void show_output(int dir, bit valid, int id, int user, bit last);
      if (!valid) return;
      if (!out_waiting[dir]) out_shown[dir] = state.now();
      if (out_symbol[dir] == null && !out_started[dir]) begin
        out_started[dir] = 1;
        if (observer != null) observer.output_start(dir, id, user, out_shown[dir]);
      end
      if (last) out_last_shown[dir] = out_shown[dir];
    endfunction

    function void take_output(int dir, longint unsigned data, int id, int user, bit last);
      if (out_symbol[dir] == null) begin
        out_symbol[dir] = new(id, user);
        out_symbol[dir].first_cycle = state.now();
        out_symbol[dir].start_seen = out_shown[dir];
        out_started[dir] = 0;
      end else if (out_symbol[dir].line != id || out_symbol[dir].user != user) begin
        gmb_vec_log::error($sformatf(
                           "%s output changed TID or TUSER inside a symbol (%0d/0x%0x to %0d/0x%0x)",
                           dir_name(
                               dir
                           ),
                           out_symbol[dir].line,
                           out_symbol[dir].user,
                           id,
                           user
                           ));
      end
      out_symbol[dir].data.push_back(data);
      out_symbol[dir].sent.push_back(state.now());
      out_tones[dir]++;
      if (last || out_symbol[dir].data.size() > 4096) begin
        out_symbol[dir].last_cycle = state.now();
        out_symbol[dir].last_shown = out_shown[dir];
        out_last_shown[dir] = 0;
        out_symbols[dir]++;
        if (!last)
          gmb_vec_log::error($sformatf("%s output symbol longer than 4,096 tones", dir_name(dir)));
        if (observer != null) observer.output_symbol(dir, out_symbol[dir]);
        out_symbol[dir] = null;
      end
    endfunction

    // A held output must keep its transfer until it is taken
    function void check_hold(int dir, bit valid, bit ready, longint unsigned data, int id, int user,
                             bit last);
      if (out_waiting[dir]) begin
        gmb_vec_log::check(valid, $sformatf("%s output dropped TVALID before TREADY", dir_name(dir)
                           ));
        if (valid)
          gmb_vec_log::check(
              data == out_data[dir] && id == out_id[dir] &&
                             user == out_user[dir] && last == out_last[dir],
              $sformatf("%s output changed a held transfer", dir_name(dir)));
      end
      out_waiting[dir] = valid && !ready;
      out_data[dir] = data;
      out_id[dir] = id;
      out_user[dir] = user;
      out_last[dir] = last;
    endfunction

    // Pins as they stood at a rising edge
    typedef struct {
      logic        rst_n;
      logic        pready;
      logic        apb_access;
      logic        apb_setup;
      logic        irq;
      logic        in_valid[3];
      logic        in_ready[3];
      logic [63:0] in_data[3];
      logic [1:0]  in_id[3];
      logic [27:0] in_user[3];
      logic        in_last[3];
      logic        out_valid[2];
      logic        out_ready[2];
      logic [63:0] out_data[2];
      logic [1:0]  out_id[2];
      logic [20:0] out_user[2];
      logic        out_last[2];
    } pins_t;

    function pins_t sample ();
      pins_t pins;
      pins.rst_n = vif.rst_n;
      pins.pready = vif.pready;
      pins.apb_access = vif.psel && vif.penable;
      pins.apb_setup = vif.psel && !vif.penable;
      pins.irq = vif.irq;
      pins.in_valid[0] = vif.s_us_tvalid;
      pins.in_ready[0] = vif.s_us_tready;
      pins.in_data[0] = vif.s_us_tdata;
      pins.in_id[0] = vif.s_us_tid;
      pins.in_user[0] = 28'(vif.s_us_tuser);
      pins.in_last[0] = vif.s_us_tlast;
      pins.in_valid[1] = vif.s_ds_tvalid;
      pins.in_ready[1] = vif.s_ds_tready;
      pins.in_data[1] = 64'(vif.s_ds_tdata);
      pins.in_id[1] = vif.s_ds_tid;
      pins.in_user[1] = 28'(vif.s_ds_tuser);
      pins.in_last[1] = vif.s_ds_tlast;
      pins.in_valid[2] = vif.s_err_tvalid;
      pins.in_ready[2] = vif.s_err_tready;
      pins.in_data[2] = 64'(vif.s_err_tdata);
      pins.in_id[2] = vif.s_err_tid;
      pins.in_user[2] = vif.s_err_tuser;
      pins.in_last[2] = vif.s_err_tlast;
      pins.out_valid[0] = vif.m_us_tvalid;
      pins.out_ready[0] = vif.m_us_tready;
      pins.out_data[0] = vif.m_us_tdata;
      pins.out_id[0] = vif.m_us_tid;
      pins.out_user[0] = vif.m_us_tuser;
      pins.out_last[0] = vif.m_us_tlast;
      pins.out_valid[1] = vif.m_ds_tvalid;
      pins.out_ready[1] = vif.m_ds_tready;
      pins.out_data[1] = 64'(vif.m_ds_tdata);
      pins.out_id[1] = vif.m_ds_tid;
      pins.out_user[1] = 21'(vif.m_ds_tuser);
      pins.out_last[1] = vif.m_ds_tlast;
      return pins;
    endfunction

    // Pins are sampled at the edge and judged a picosecond later, so the APB master has passed
    // its access of the same edge on first
    task automatic run();
      gmb_vec_beat_t beat;
      pins_t pins;
      int unsigned reset_edges = 0;
      forever begin
        @(posedge vif.clk);
        pins = sample ();
        #1;
        state.cycle = state.now();

        // Reset view
        if (pins.rst_n !== 1'b1) begin
          if (!state.in_reset) begin
            state.reset_count++;
            forget_partial();
            if (observer != null) observer.reset_seen(state.now());
          end
          state.in_reset = 1;
          state.edges_since_release = 0;
          reset_edges++;
        end else if (state.in_reset) begin
          state.in_reset = 0;
          state.edges_since_release = 1;
        end else if (state.edges_since_release <= ReleaseEdges) begin
          state.edges_since_release++;

          // The model restarts one edge ahead of the first live cycle, before any access of it
          if (state.edges_since_release == ReleaseEdges && observer != null)
            observer.reset_done(state.now() + 1);
        end
        if (pins.rst_n === 1'b1) reset_edges = 0;

        // From a random start the synchronized reset can be low from time 0, so
        // it never falls and the flops' asynchronous reset first acts at the
        // first edge. The outputs are judged from the second edge of a reset.
        if (!state.ports_live()) begin
          if (!(pins.rst_n !== 1'b1 && reset_edges < 2)) begin
            if (pins.in_ready[0] === 1'b1 || pins.in_ready[1] === 1'b1 ||
                pins.in_ready[2] === 1'b1 || pins.pready === 1'b1)
              gmb_vec_log::error(
                  $sformatf(
                  "a port is ready in reset (edge %0d after release)", state.edges_since_release));
            if (pins.out_valid[0] === 1'b1 || pins.out_valid[1] === 1'b1 || pins.irq === 1'b1)
              gmb_vec_log::error($sformatf(
                                 "an output is valid in reset (m_us_tvalid %b, m_ds_tvalid %b, irq %b)",
                                 pins.out_valid[0],
                                 pins.out_valid[1],
                                 pins.irq
                                 ));
          end

          // Nothing is taken in reset, the first edge included
          out_waiting[0] = 0;
          out_waiting[1] = 0;
          in_stalled[0]  = 0;
          in_stalled[1]  = 0;
          continue;
        end
        if (state.edges_since_release == ReleaseEdges + 1) begin
          state.edges_since_release++;
          if (pins.in_valid[0] === 1'b1 && pins.in_ready[0] === 1'b1)
            gmb_vec_cover::hit("us_transfer_first_cycle");
          if (pins.in_valid[1] === 1'b1 && pins.in_ready[1] === 1'b1)
            gmb_vec_cover::hit("ds_transfer_first_cycle");
          if (pins.apb_setup === 1'b1) gmb_vec_cover::hit("apb_setup_first_cycle");
        end

        // Inputs
        for (int dir = 0; dir < 2; dir++) begin
          watch_stall(dir, pins.in_valid[dir] === 1'b1, pins.in_ready[dir] === 1'b1,
                      pins.in_id[dir], pins.in_user[dir]);
          if (pins.in_valid[dir] === 1'b1 && pins.in_ready[dir] === 1'b1)
            take_input(dir, pins.in_data[dir], pins.in_id[dir], pins.in_user[dir],
                       pins.in_last[dir]);
        end
        if (pins.in_valid[2] === 1'b1 && pins.in_ready[2] !== 1'b1) err_stall_cycles++;
        if (pins.in_valid[2] === 1'b1 && pins.in_ready[2] === 1'b1) begin
          beat.data = pins.in_data[2];
          beat.id   = pins.in_id[2];
          beat.user = pins.in_user[2];
          beat.last = pins.in_last[2];
          err_samples++;
          if (observer != null) observer.err_sample(beat, state.now());
        end

        // Outputs
        for (int dir = 0; dir < 2; dir++) begin
          show_output(dir, pins.out_valid[dir] === 1'b1, pins.out_id[dir], pins.out_user[dir],
                      pins.out_last[dir] === 1'b1);
          check_hold(dir, pins.out_valid[dir] === 1'b1, pins.out_ready[dir] === 1'b1,
                     pins.out_data[dir], pins.out_id[dir], pins.out_user[dir], pins.out_last[dir]);
          if (pins.out_valid[dir] === 1'b1 && $isunknown(
                  {pins.out_data[dir], pins.out_id[dir], pins.out_user[dir], pins.out_last[dir]}
              ))
            gmb_vec_log::error($sformatf("%s output carries unknown bits", dir_name(dir)));
          if (pins.out_valid[dir] === 1'b1 && pins.out_ready[dir] === 1'b1)
            take_output(dir, pins.out_data[dir], pins.out_id[dir], pins.out_user[dir],
                        pins.out_last[dir]);
        end
      end
    endtask

    // Interrupt after the updates of each rising edge
    task automatic watch_irq();
      forever begin
        @(negedge vif.clk);
        if (state.ports_live() && observer != null)
          observer.irq_seen(state.now() - 1, vif.irq === 1'b1);
      end
    endtask
  endclass

endpackage
