// Upstream update tests: the UPDATE_BUSY window and sync sets skipped behind an update

package gmb_vec_tb_busy_tests_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_vec_tb_util_pkg::*;
  import gmb_vec_tb_agents_pkg::*;
  import gmb_vec_tb_model_pkg::*;
  import gmb_vec_tb_env_pkg::*;
  import gmb_vec_tb_tests_pkg::*;

  localparam int BusyBit = 8;
  localparam int BusyBandTones = 32;

  // A set leaves this many cycles before its first member is shown, with m_tready high between
  localparam int LeaveLead = 14;

  // The matrix reads at most this many tones ahead of the output
  localparam int ReadAhead = 12;

  // Cycle limits of the waits
  localparam int HoldLimit = 20000;
  localparam int EndLimit = 40000;
  localparam int TailCycles = 300;

  // One upstream symbol, at the input and at the output
  class gmb_vec_busy_symbol;
    int     line;
    int     user;
    longint first_in;
    longint last_in;
    longint shown;
    longint last_shown;
    longint sent       [$];
    bit     steady;

    function new(int line, int user);
      this.line  = line;
      this.user  = user;
      first_in   = -1;
      last_in    = -1;
      shown      = -1;
      last_shown = -1;
      steady     = 0;
    endfunction

    function bit of_set(int index);
      return (user & 'hFFFF) == (index & 'hFFFF) && !user[20];
    endfunction
  endclass

  // Upstream symbols in and out, m_us_tready runs and the rises of irq
  class gmb_vec_busy_watch;
    gmb_vec_monitor     mon;
    gmb_vec_state       state;
    gmb_vec_busy_symbol inputs         [$];
    gmb_vec_busy_symbol outputs        [$];
    gmb_vec_busy_symbol arriving;
    gmb_vec_busy_symbol sending;
    longint             irq_rises      [$];
    bit                 irq_before;
    int                 ready_high_run;

    function new(gmb_vec_monitor mon, gmb_vec_state state);
      this.mon = mon;
      this.state = state;
      arriving = null;
      sending = null;
      irq_before = 0;
      ready_high_run = 0;
    endfunction

    function bit input_idle();
      return arriving == null;
    endfunction

    task automatic run();
      gmb_vec_monitor::pins_t pins;
      longint                 cycle;
      forever begin
        @(posedge mon.vif.clk);
        pins = mon.sample();
        #1;
        if (!state.ports_live()) continue;
        cycle = state.now();

        // Input
        if (pins.in_valid[0] === 1'b1 && pins.in_ready[0] === 1'b1) begin
          if (arriving == null) begin
            arriving = new(pins.in_id[0], int'(pins.in_user[0]));
            arriving.first_in = cycle;
            inputs.push_back(arriving);
          end
          if (pins.in_last[0] === 1'b1) begin
            arriving.last_in = cycle;
            arriving = null;
          end
        end

        // Output, with m_tready high over the cycles from the latest leave to the first show
        ready_high_run = pins.out_ready[0] === 1'b1 ? ready_high_run + 1 : 0;
        if (pins.out_valid[0] === 1'b1 && sending == null) begin
          sending = new(pins.out_id[0], int'(pins.out_user[0]));
          sending.shown = cycle;
          sending.steady = ready_high_run > LeaveLead;
          outputs.push_back(sending);
        end
        if (pins.out_valid[0] === 1'b1 && pins.out_last[0] === 1'b1 && sending.last_shown < 0)
          sending.last_shown = cycle;
        if (pins.out_valid[0] === 1'b1 && pins.out_ready[0] === 1'b1) begin
          sending.sent.push_back(cycle);
          if (pins.out_last[0] === 1'b1) sending = null;
        end

        if (pins.irq === 1'b1 && !irq_before) irq_rises.push_back(cycle);
        irq_before = pins.irq === 1'b1;
      end
    endtask
  endclass

  // STATUS as one poll read it, in the cycle its access completed
  typedef struct {
    longint cycle;
    int     value;
  } gmb_vec_busy_sample_t;

  // Where a set that updates may and must show UPDATE_BUSY
  typedef struct {
    int     index;
    longint leave_from;
    longint shown;
    longint walk_from;
    longint done;
    bit     cut;
  } gmb_vec_busy_span_t;

  // Common steps: set-up, our own monitor, a STATUS poll in every free APB cycle and its judge.
  //
  // A sample may read UPDATE_BUSY set only from the earliest cycle in which a set that updates
  // can have left until its update end is seen on irq, and must read clear everywhere else. The
  // set leaves when the matrix takes its first member: not before its last member's last input
  // tone, nor before the tone 12 places from the end of the symbol ahead is sent, and exactly 14
  // cycles before its first tone is shown while m_tready stays high. From the cycle the last
  // member's last tone is shown (its errors are formed, so the walk runs) to three cycles before
  // the end is seen, and from the first sample that reads it set, it must read set. One cycle of
  // slack at each edge covers where the block places an event inside its cycle.
  //
  // This catches busy raised when a sync set becomes complete or reaches the head instead of
  // when it leaves, raised by a data set, an incomplete sync set or a skipped one, held past the
  // update's end or a flush's drop, re-armed by a set skipped behind it, dropped before the walk
  // ends or between members, never raised, and any other STATUS bit set with no flush or clear
  // running.
  class gmb_vec_busy_test extends gmb_vec_sync_behind_test;
    gmb_vec_busy_watch    watch;
    gmb_vec_busy_sample_t samples      [$];
    bit                   polling;
    bit                   poll_running;
    int                   first_output;
    longint               round_start;
    int                   timeout;
    longint               flush_write;
    longint               flush_drop;

    function new(gmb_vec_env env, string name);
      super.new(env);
      this.name = name;
      watch = new(env.mon, env.state);
      polling = 0;
      poll_running = 0;
      flush_write = -1;
      flush_drop = -1;
    endfunction

    // Cleared tables, pattern, pilots and steps, D loaded on the band, all four lines vectored
    task automatic prepare(int period);
      int count;
      backpressure(100);
      lo = env.rng.range(0, 32);
      hi = lo + BusyBandTones - 1;
      dstep = env.rng.range(1, 4);
      set_index = env.rng.range('h100, 'h7F00);
      timeout = env.rng.range(3000, 3600);
      fork
        watch.run();
      join_none

      env.clear_all(DirUs);
      env.configure(DirUs, 0, 0, 9, lo, hi);
      env.write_dir(DirUs, RegPatternAddr, 0);
      for (int tone = 0; tone < BehindTones; tone++) begin
        pattern[tone] = env.rng.range(0, 255);
        env.write_dir(DirUs, RegPatternData, pattern[tone]);
      end
      env.write_dir(DirUs, RegPilotLog2, BehindPilotLog2);
      for (int line = 0; line < 4; line++) begin
        pilot_word[line] = env.rng.word();
        for (int word = 0; word < 8; word++)
        env.write_dir(DirUs, RegPilot + 'h20 * line + 4 * word,
                      word == 0 ? pilot_word[line] : env.rng.word());
      end
      env.steps(DirUs, 4, dstep);
      env.write_dir(DirUs, RegSetTimeout, timeout);
      env.sync_period(DirUs, period);
      count = env.rng.range(0, 'hFFFF);
      env.sync_reference(DirUs, set_index, 0, count);

      for (int line = 0; line < 4; line++)
        for (int tone = lo; tone <= hi; tone++) begin
          d_re[line][tone] = (env.rng.chance(50) ? -1 : 1) * env.rng.range(1 << 19, 1 << 22);
          d_im[line][tone] = (env.rng.chance(50) ? -1 : 1) * env.rng.range(1 << 19, 1 << 22);
          env.write_dir(DirUs, RegDiagAddr, (line << 16) | tone);
          env.write_dir(DirUs, RegDiagDRe, d_re[line][tone]);
          env.write_dir(DirUs, RegDiagDIm, d_im[line][tone]);
        end
      env.write_dir(DirUs, RegVecMask, AllLines);
      env.watch_update_irq();
      gmb_vec_log::note($sformatf(
                        "band %0d to %0d, SET_TIMEOUT %0d, SYNC_PERIOD %0d, DSTEP %0d",
                        lo,
                        hi,
                        timeout,
                        period,
                        dstep
                        ));
    endtask

    // The next set index that is a sync set, or a data set, by our own reference
    function int next_index(bit sync);
      while ((env.sync[DirUs].peek(set_index & 'hFFFF) >= 0) != sync) set_index++;
      return set_index++;
    endfunction

    // Poll reads take the bus only when no other access waits for it
    task automatic poll();
      int value;
      longint cycle;
      gmb_vec_busy_sample_t sample;
      while (polling) begin
        env.apb.poll_read(DirBaseUs + RegStatus, value, cycle);
        sample.cycle = cycle;
        sample.value = value;
        samples.push_back(sample);
        @(negedge env.vif.clk);
        #1;
      end
      poll_running = 0;
    endtask

    task automatic start_round();
      samples.delete();
      flush_write  = -1;
      flush_drop   = -1;
      first_output = watch.outputs.size();
      round_start  = env.state.now();
      polling      = 1;
      poll_running = 1;
      fork
        poll();
      join_none
    endtask

    task automatic stop_round();
      env.cycles(TailCycles);
      polling = 0;
      wait (!poll_running);
    endtask

    function gmb_vec_busy_symbol member(int index, int position);
      int seen;
      seen = 0;
      for (int entry = first_output; entry < watch.outputs.size(); entry++)
      if (watch.outputs[entry].of_set(index)) begin
        seen++;
        if (seen == position) return watch.outputs[entry];
      end
      return null;
    endfunction

    // The last member's last input tone, which makes the set complete
    function longint completed(int index);
      longint last;
      last = -1;
      foreach (watch.inputs[entry])
      if (watch.inputs[entry].of_set(index) && watch.inputs[entry].last_in > last)
        last = watch.inputs[entry].last_in;
      return last;
    endfunction

    function gmb_vec_busy_symbol output_before(gmb_vec_busy_symbol symbol);
      for (int entry = 1; entry < watch.outputs.size(); entry++)
      if (watch.outputs[entry] == symbol) return watch.outputs[entry-1];
      return null;
    endfunction

    // Earliest cycle, less one, in which the matrix can have taken the set's first member
    function longint leave_from(int index, gmb_vec_busy_symbol first);
      gmb_vec_busy_symbol ahead;
      longint low;
      if (first.steady) return first.shown - LeaveLead - 1;
      low   = completed(index);
      ahead = output_before(first);
      if (ahead != null && ahead.sent.size() > ReadAhead && ahead.sent[$-ReadAhead] > low)
        low = ahead.sent[$-ReadAhead];
      return low - 1;
    endfunction

    // Busy span of a set that updates. The end is the first rise of irq after the leave and
    // after the end given, so each rise belongs to one set.
    function bit span_of(int index, int members, longint after, output gmb_vec_busy_span_t span,
                         input string what);
      gmb_vec_busy_symbol first;
      gmb_vec_busy_symbol last;
      span.index = index;
      span.done = -1;
      first = member(index, 1);
      last = member(index, members);
      if (first == null || last == null || last.last_shown < 0 || last.sent.size() == 0) begin
        gmb_vec_log::error($sformatf("%s: set 0x%04x did not leave whole", what, index & 'hFFFF));
        return 0;
      end

      span.leave_from = leave_from(index, first);
      span.shown = first.shown;
      span.cut = 0;
      span.walk_from = last.last_shown;

      foreach (watch.irq_rises[position])
      if (watch.irq_rises[position] > span.leave_from && watch.irq_rises[position] > after) begin
        span.done = watch.irq_rises[position];
        break;
      end
      gmb_vec_log::check(span.done >= 0, $sformatf(
                         "%s: no update end seen on irq for set 0x%04x", what, index & 'hFFFF));
      return span.done >= 0;
    endfunction

    function int samples_between(longint from, longint to);
      int found;
      found = 0;
      foreach (samples[position])
      if (samples[position].cycle >= from && samples[position].cycle <= to) found++;
      return found;
    endfunction

    function int rises_between(longint from, longint to);
      int found;
      found = 0;
      foreach (watch.irq_rises[position])
      if (watch.irq_rises[position] >= from && watch.irq_rises[position] <= to) found++;
      return found;
    endfunction

    // Every sample of the round against the spans of the sets that update
    function void judge(gmb_vec_busy_span_t spans[$], string what);
      int    must_clear;
      int    must_set;
      int    either;
      int    clear_bad;
      int    set_bad;
      int    other_bad;
      string clear_first;
      string set_first;
      string other_first;
      string span_text;
      longint rise;
      longint fall;
      int    dip_bad;
      string dip_first;
      int    kind;
      bit    busy;
      longint cycle;
      must_clear = 0;
      must_set = 0;
      either = 0;
      clear_bad = 0;
      set_bad = 0;
      other_bad = 0;
      dip_bad = 0;
      span_text = "";
      foreach (spans[position]) begin
        rise = -1;
        fall = -1;
        foreach (samples[sample])
        if (samples[sample].cycle >= spans[position].leave_from &&
            samples[sample].cycle <= spans[position].done && samples[sample].value[BusyBit]) begin
          if (rise < 0) rise = samples[sample].cycle;
          fall = samples[sample].cycle;
        end

        // Once set, it stays set until the update ends
        foreach (samples[sample])
        if (!spans[position].cut && rise >= 0 && samples[sample].cycle > rise &&
            samples[sample].cycle <= spans[position].done - 3 && !samples[sample].value[BusyBit])
        begin
          if (dip_bad == 0)
            dip_first = $sformatf(
                "cycle %0d after it read set in cycle %0d", samples[sample].cycle, rise
            );
          dip_bad++;
        end
        span_text = {
          span_text,
          $sformatf(
              " set 0x%04x may from %0d, shown %0d, must from %0d, end %0d, read set from %0d to %0d;",
              spans[position].index & 'hFFFF,
              spans[position].leave_from,
              spans[position].shown,
              spans[position].walk_from,
              spans[position].done,
              rise,
              fall
          )
        };
      end

      foreach (samples[sample]) begin
        cycle = samples[sample].cycle;
        busy  = samples[sample].value[BusyBit];
        kind  = 0;
        foreach (spans[position]) begin
          if (cycle >= spans[position].leave_from && cycle <= spans[position].done && kind < 1)
            kind = 1;
          if (!spans[position].cut && cycle >= spans[position].walk_from &&
              cycle <= spans[position].done - 3)
            kind = 2;
        end
        case (kind)
          0: begin
            must_clear++;
            if (busy) begin
              if (clear_bad == 0) clear_first = $sformatf("cycle %0d", cycle);
              clear_bad++;
            end
          end
          2: begin
            must_set++;
            if (!busy) begin
              if (set_bad == 0) set_first = $sformatf("cycle %0d", cycle);
              set_bad++;
            end
          end
          default: either++;
        endcase
        if ((samples[sample].value & ~(1 << BusyBit) &
             ~((cycle > flush_write && cycle < flush_drop) ? 1 : 0)) != 0) begin
          if (other_bad == 0)
            other_first = $sformatf("0x%08x in cycle %0d", samples[sample].value, cycle);
          other_bad++;
        end
      end

      gmb_vec_log::note($sformatf(
                        "%s: %0d STATUS samples from cycle %0d, %0d must read clear, %0d set, %0d either;%s",
                        what,
                        samples.size(),
                        round_start,
                        must_clear,
                        must_set,
                        either,
                        span_text
                        ));
      gmb_vec_log::check(clear_bad == 0, $sformatf(
                         "%s: UPDATE_BUSY set in %0d of %0d samples where no update can run, first in %s;%s",
                         what,
                         clear_bad,
                         must_clear,
                         clear_first,
                         span_text
                         ));
      gmb_vec_log::check(set_bad == 0, $sformatf(
                         "%s: UPDATE_BUSY clear in %0d of %0d samples while an update walks, first in %s;%s",
                         what,
                         set_bad,
                         must_set,
                         set_first,
                         span_text
                         ));
      gmb_vec_log::check(dip_bad == 0, $sformatf(
                         "%s: UPDATE_BUSY fell in %0d samples before its update ended, first in %s;%s",
                         what,
                         dip_bad,
                         dip_first,
                         span_text
                         ));
      gmb_vec_log::check(other_bad == 0, $sformatf(
                         "%s: STATUS shows a flush or clear busy in %0d samples with none running, first %s",
                         what,
                         other_bad,
                         other_first
                         ));
      gmb_vec_log::check(samples.size() > 0, $sformatf("%s: no STATUS sample taken", what));
    endfunction

    // Samples in a stretch that must read clear, or the case was not reached
    function void reached(longint from, longint to, string stretch, string what);
      int found;
      found = samples_between(from, to);
      gmb_vec_log::check(found > 0, $sformatf(
                         "%s: no STATUS sample %s (cycles %0d to %0d), so the case is not reached",
                         what,
                         stretch,
                         from,
                         to
                         ));
    endfunction

    task automatic expect_counts(int done_before, int skip_before, int missing_before[4],
                                 int done_added, int skip_added, int missing_added[4], string what);
      int done;
      int skip;
      int missing[4];
      read_counts(done, skip, missing);
      gmb_vec_log::check(((done - done_before) & 'hFFFF) == done_added, $sformatf(
                         "%s: US_SYNC_DONE rose by %0d, expected %0d",
                         what,
                         (done - done_before) & 'hFFFF,
                         done_added
                         ));
      gmb_vec_log::check(((skip - skip_before) & 'hFFFF) == skip_added, $sformatf(
                         "%s: US_SYNC_SKIP rose by %0d, expected %0d",
                         what,
                         (skip - skip_before) & 'hFFFF,
                         skip_added
                         ));
      for (int line = 0; line < 4; line++)
        gmb_vec_log::check(((missing[line] - missing_before[line]) & 'hFFFF) == missing_added[line],
                           $sformatf(
                           "%s: MISSING[%0d] rose by %0d, expected %0d",
                           what,
                           line,
                           (missing[line] - missing_before[line]) & 'hFFFF,
                           missing_added[line]
                           ));
    endtask

    // Hold m_us_tready low until every symbol given has been taken, then a while longer
    task automatic store_all(longint until_cycle, string what);
      longint start;
      start = env.state.now();
      while ((!env.src[PortUs].idle() || !watch.input_idle() || env.state.now() < until_cycle) &&
             env.state.now() - start < HoldLimit)
        @(negedge env.vif.clk);
      gmb_vec_log::check(env.src[PortUs].idle() && watch.input_idle(), $sformatf(
                         "%s: the input did not take the symbols with the output held", what));
    endtask

    task automatic resume_output(bit pressure);
      env.ready[DirUs].ready_percent = pressure ? env.rng.range(50, 80) : 100;
      env.ready[DirUs].force_low = 0;
    endtask

    function string pace(bit pressure);
      return pressure ? $sformatf("m_us_tready %0d%%", env.ready[DirUs].ready_percent) :
          "full rate";
    endfunction

    function int line_mask(int missing_mask);
      return AllLines & ~missing_mask;
    endfunction
  endclass

  // UPDATE_BUSY polled around complete, data, incomplete and skipped sync sets
  class gmb_vec_busy_window_test extends gmb_vec_busy_test;
    function new(gmb_vec_env env);
      super.new(env, "vec_busy_window");
    endfunction

    // A complete sync set stored behind a plain symbol that holds the head with the output low.
    // The set cannot leave before the plain symbol's tail is read, so busy must stay clear.
    task automatic held_behind_plain(bit pressure);
      int done_before;
      int skip_before;
      int missing_before[4];
      int none[4] = '{0, 0, 0, 0};
      int index;
      longint stored;
      string what;
      gmb_vec_busy_span_t spans[$];
      gmb_vec_busy_span_t span;
      read_counts(done_before, skip_before, missing_before);
      start_round();
      env.ready[DirUs].force_low = 1;
      index = next_index(1);
      env.send_symbol(DirUs, env.rng.range(0, 3), (1 << 20) | (index & 'hFFFF), BehindTones);
      void'(send_set(index, AllLines, 0));
      store_all(0, "plain symbol ahead of a sync set");
      stored = env.state.now();
      env.cycles(env.rng.range(200, 600));
      resume_output(pressure);
      what = $sformatf("sync set 0x%04x held behind a plain symbol, %s", index & 'hFFFF,
                       pace(pressure));
      env.wait_updates(env.updates_seen + 1, EndLimit);
      env.drain();
      stop_round();
      if (span_of(index, 4, round_start, span, what)) spans.push_back(span);
      judge(spans, what);
      reached(completed(index), stored + 100, "while the complete set is held", what);
      expect_counts(done_before, skip_before, missing_before, 1, 0, none, what);
      gmb_vec_cover::hit("us_busy_held_complete");
    endtask

    // A complete data set, then right behind it a complete sync set
    task automatic data_then_sync(bit pressure);
      int done_before;
      int skip_before;
      int missing_before[4];
      int none[4] = '{0, 0, 0, 0};
      int data_index;
      int index;
      string what;
      gmb_vec_busy_symbol data_first;
      gmb_vec_busy_span_t spans[$];
      gmb_vec_busy_span_t span;
      read_counts(done_before, skip_before, missing_before);
      start_round();
      resume_output(pressure);
      data_index = next_index(0);
      void'(send_set(data_index, AllLines, 0));
      index = next_index(1);
      void'(send_set(index, AllLines, 0));
      what = $sformatf(
          "data set 0x%04x and sync set 0x%04x, %s",
          data_index & 'hFFFF,
          index & 'hFFFF,
          pace(
              pressure
          )
      );
      env.wait_updates(env.updates_seen + 1, EndLimit);
      env.drain();
      stop_round();
      if (span_of(index, 4, round_start, span, what)) begin
        spans.push_back(span);
        data_first = member(data_index, 1);
        if (data_first != null)
          reached(data_first.shown, span.leave_from - 1, "while the data set leaves", what);
        reached(completed(index), span.leave_from - 1,
                "while the complete sync set waits behind the data set", what);
      end
      judge(spans, what);
      expect_counts(done_before, skip_before, missing_before, 1, 0, none, what);
      gmb_vec_cover::hit("us_busy_data_set");
    endtask

    // An incomplete sync set closed by the time-out, with no update running
    task automatic incomplete_alone(bit pressure);
      int done_before;
      int skip_before;
      int missing_before[4];
      int missing_added[4];
      int missing;
      int index;
      string what;
      gmb_vec_busy_symbol first;
      gmb_vec_busy_symbol last;
      gmb_vec_busy_span_t spans[$];
      read_counts(done_before, skip_before, missing_before);
      start_round();
      resume_output(pressure);
      missing = 1 << env.rng.range(0, 3);
      for (int line = 0; line < 4; line++) missing_added[line] = missing[line];
      index = next_index(1);
      void'(send_set(index, line_mask(missing), 0));
      what = $sformatf("sync set 0x%04x without lines 0x%0x alone, %s", index & 'hFFFF, missing,
                       pace(pressure));
      env.drain(timeout + 20000);
      stop_round();
      judge(spans, what);
      first = member(index, 1);
      last  = member(index, 3);
      if (first != null && last != null && last.sent.size() > 0)
        reached(first.shown - LeaveLead, last.sent[$], "while the incomplete set leaves", what);
      else gmb_vec_log::error($sformatf("%s: the incomplete set did not leave whole", what));
      gmb_vec_log::check(rises_between(round_start, env.state.now()) == 0, $sformatf(
                         "%s: an update end was seen on irq", what));
      expect_counts(done_before, skip_before, missing_before, 0, 0, missing_added, what);
      gmb_vec_cover::hit("us_busy_incomplete_alone");
    endtask

    // Two complete sync sets stored back to back. The second leaves during the first one's
    // update, so it is skipped, and busy must fall at that update's end while it is still sent.
    task automatic skipped_pair(bit pressure);
      int done_before;
      int skip_before;
      int missing_before[4];
      int none[4] = '{0, 0, 0, 0};
      int first_index;
      int index;
      string what;
      gmb_vec_busy_symbol skipped_first;
      gmb_vec_busy_symbol skipped_last;
      gmb_vec_busy_span_t spans[$];
      gmb_vec_busy_span_t span;
      read_counts(done_before, skip_before, missing_before);
      start_round();
      env.ready[DirUs].force_low = 1;
      first_index = next_index(1);
      void'(send_set(first_index, AllLines, 0));
      index = next_index(1);
      void'(send_set(index, AllLines, 0));
      store_all(0, "two sync sets");
      resume_output(pressure);
      what = $sformatf(
          "sync set 0x%04x skipped behind sync set 0x%04x, %s",
          index & 'hFFFF,
          first_index & 'hFFFF,
          pace(
              pressure
          )
      );
      env.wait_updates(env.updates_seen + 1, EndLimit);
      env.drain();
      stop_round();
      if (span_of(first_index, 4, round_start, span, what)) begin
        spans.push_back(span);
        skipped_first = member(index, 1);
        skipped_last  = member(index, 4);
        if (skipped_first != null && skipped_last != null && skipped_last.sent.size() > 0) begin
          gmb_vec_log::check(skipped_first.shown < span.done, $sformatf(
                             "%s: the second set was shown in cycle %0d, after the update end in cycle %0d, so it may not have been skipped",
                             what,
                             skipped_first.shown,
                             span.done
                             ));
          reached(span.done + 1, skipped_last.sent[$],
                  "after the update end while the skipped set is sent", what);
        end else gmb_vec_log::error($sformatf("%s: the skipped set did not leave whole", what));
      end
      judge(spans, what);
      gmb_vec_log::check(rises_between(round_start, env.state.now()) == 1, $sformatf(
                         "%s: %0d update ends seen on irq, expected 1",
                         what,
                         rises_between(
                             round_start, env.state.now()
                         )
                         ));
      expect_counts(done_before, skip_before, missing_before, 1, 1, none, what);
      gmb_vec_cover::hit("us_busy_skipped");
    endtask

    // A complete sync set cut by a flush while its second member is sent. The set makes no
    // update, so busy must read clear from the first sample that shows the drop, and a complete
    // sync set after the flush must update.
    task automatic cut_by_flush(bit pressure);
      int done_before;
      int skip_before;
      int missing_before[4];
      int none[4] = '{0, 0, 0, 0};
      int cut_index;
      int index;
      int position;
      longint start;
      string what;
      gmb_vec_busy_symbol second;
      gmb_vec_busy_span_t spans[$];
      gmb_vec_busy_span_t span;
      read_counts(done_before, skip_before, missing_before);
      start_round();
      env.ready[DirUs].force_low = 1;
      cut_index = next_index(1);
      void'(send_set(cut_index, AllLines, 0));
      store_all(0, "sync set to be cut");
      resume_output(pressure);
      what   = $sformatf("sync set 0x%04x cut by a flush, %s", cut_index & 'hFFFF, pace(pressure));

      // The write lands in the second member, then the drop is taken from the polls
      start  = env.state.now();
      second = null;
      while (second == null && env.state.now() - start < HoldLimit) begin
        @(negedge env.vif.clk);
        second = member(cut_index, 2);
      end
      if (second == null) begin
        gmb_vec_log::error($sformatf("%s: the second member was never shown", what));
        stop_round();
        return;
      end
      env.cycles(env.rng.range(20, 300));
      env.write_dir(DirUs, RegCtrl, CtrlFlush);
      flush_write = env.apb.last_done_cycle;
      position = samples.size();
      start = env.state.now();
      while (flush_drop < 0 && env.state.now() - start < HoldLimit) begin
        @(negedge env.vif.clk);
        for (; position < samples.size(); position++)
        if (samples[position].cycle > flush_write && !samples[position].value[0] && flush_drop < 0)
          flush_drop = samples[position].cycle;
      end
      gmb_vec_log::check(flush_drop >= 0, $sformatf("%s: FLUSH_BUSY never read clear", what));
      void'(env.ref_model.event_seen(EventFlushDone, DirUs, env.state.now()));

      // A complete sync set after the drop updates
      index = next_index(1);
      void'(send_set(index, AllLines, 0));
      env.wait_updates(env.updates_seen + 1, EndLimit);
      env.drain();
      stop_round();

      span.index = cut_index;
      span.cut = 1;
      span.shown = member(cut_index, 1).shown;
      span.leave_from = leave_from(cut_index, member(cut_index, 1));
      span.walk_from = -1;
      span.done = flush_drop;
      spans.push_back(span);
      gmb_vec_log::check(second.sent.size() > 0 && member(cut_index, 3) == null, $sformatf(
                         "%s: the flush written in cycle %0d did not cut the set in its second member",
                         what,
                         flush_write
                         ));
      if (span_of(index, 4, flush_drop, span, what)) begin
        reached(flush_drop + 1, span.leave_from - 1, "after the drop", what);
        spans.push_back(span);
      end
      judge(spans, what);
      gmb_vec_log::check(rises_between(round_start, env.state.now()) == 1, $sformatf(
                         "%s: %0d update ends seen on irq, expected 1",
                         what,
                         rises_between(
                             round_start, env.state.now()
                         )
                         ));
      expect_counts(done_before, skip_before, missing_before, 1, 0, none, what);
      gmb_vec_cover::hit("us_busy_flush_cut");
    endtask

    virtual task run();
      int order[$];
      prepare(2);
      for (int pass = 0; pass < 2; pass++) begin
        order = '{0, 1, 2, 3};
        order.shuffle();
        foreach (order[position])
        case (order[position])
          0: held_behind_plain(pass);
          1: data_then_sync(pass);
          2: incomplete_alone(pass);
          default: skipped_pair(pass);
        endcase
      end

      // Dropped symbols stay in the scoreboard's own order record, so it stops here
      env.sb.order_check = 0;
      cut_by_flush(0);
      cut_by_flush(1);
      env.drain();
      env.read_counters();
    endtask
  endclass

  // An incomplete sync set skipped behind the update of the complete set ahead of it, with a
  // complete sync set stored right behind, which must update
  class gmb_vec_skip_behind_test extends gmb_vec_busy_test;
    function new(gmb_vec_env env);
      super.new(env, "vec_skip_behind");
    endfunction

    task automatic skip_round(int missing, bit pressure);
      int done_before;
      int skip_before;
      int missing_before[4];
      int missing_added[4];
      int late_before[4];
      int late_after[4];
      int first_index;
      int incomplete;
      int index;
      int count;
      int status2;
      longint updates_before;
      longint closed;
      string what;
      gmb_vec_busy_symbol incomplete_first;
      gmb_vec_busy_span_t spans[$];
      gmb_vec_busy_span_t span;

      read_counts(done_before, skip_before, missing_before);
      for (int line = 0; line < 4; line++) begin
        env.read_dir(DirUs, RegLate + 4 * line, late_before[line]);
        missing_added[line] = missing[line];
      end
      env.write(RegIrqStatus2, 1 << 8);
      updates_before = env.updates_seen;

      // Complete, incomplete and complete, stored until the incomplete one has timed out
      start_round();
      env.ready[DirUs].force_low = 1;
      keep_before();
      first_index = next_index(1);
      count = send_set(first_index, AllLines, 1);
      expect_update(count);
      incomplete = next_index(1);
      void'(send_set(incomplete, line_mask(missing), 0));
      index = next_index(1);
      count = send_set(index, AllLines, 1);
      expect_update(count);
      store_all(0, "three sync sets");
      closed = -1;
      foreach (watch.inputs[entry])
        if (watch.inputs[entry].of_set(incomplete) && closed < 0)
          closed = watch.inputs[entry].first_in + timeout;
      store_all(closed + 50, "three sync sets");
      resume_output(pressure);
      what = $sformatf(
          "sync set 0x%04x without lines 0x%0x between sync sets 0x%04x and 0x%04x, %s",
          incomplete & 'hFFFF,
          missing,
          first_index & 'hFFFF,
          index & 'hFFFF,
          pace(
              pressure
          )
      );

      env.wait_updates(updates_before + 2, EndLimit);
      env.drain();
      stop_round();

      // The incomplete set leaves during the first update and the last set after its end
      if (span_of(first_index, 4, round_start, span, what)) begin
        spans.push_back(span);
        incomplete_first = member(incomplete, 1);
        if (incomplete_first != null)
          gmb_vec_log::check(incomplete_first.shown < span.done, $sformatf(
                             "%s: the incomplete set was shown in cycle %0d, after the update end in cycle %0d, so the case is not reached",
                             what,
                             incomplete_first.shown,
                             span.done
                             ));
        else gmb_vec_log::error($sformatf("%s: the incomplete set did not leave", what));
        if (span_of(index, 4, span.done, span, what)) begin
          gmb_vec_log::check(span.leave_from > spans[0].done, $sformatf(
                             "%s: the last set may have left in cycle %0d, before the update end in cycle %0d, so the case is not reached",
                             what,
                             span.leave_from + 1,
                             spans[0].done
                             ));
          reached(spans[0].done + 1, span.leave_from - 1,
                  "after the first update while the incomplete set is sent", what);
          spans.push_back(span);
        end
      end
      judge(spans, what);

      // Counters, the skip interrupt, then D and R
      expect_counts(done_before, skip_before, missing_before, 2, 1, missing_added, what);
      gmb_vec_log::check(
          env.updates_seen - updates_before == 2, $sformatf(
          "%s: %0d update ends seen on irq, expected 2", what, env.updates_seen - updates_before));
      env.read(RegIrqStatus2, status2);
      gmb_vec_log::check(status2[8], $sformatf(
                         "%s: IRQ_STATUS2 reads 0x%08x, the skip bit is clear", what, status2));
      env.write(RegIrqStatus2, 1 << 8);
      for (int line = 0; line < 4; line++) begin
        env.read_dir(DirUs, RegLate + 4 * line, late_after[line]);
        gmb_vec_log::check(
            late_after[line] == late_before[line], $sformatf(
            "%s: LATE[%0d] rose by %0d", what, line, (late_after[line] - late_before[line]) & 'hFFFF
            ));
      end
      check_diag(what);
      gmb_vec_cover::hit(pressure ? "us_skip_behind_pressure" : "us_skip_behind_full_rate");
    endtask

    virtual task run();
      int lines[$];
      prepare(1);
      for (int pass = 0; pass < 2; pass++) begin
        lines = '{0, 1, 2, 3};
        lines.shuffle();
        skip_round(1 << lines[0], pass);
        skip_round(1 << lines[1], pass);
        skip_round((1 << lines[2]) | (1 << lines[3]), pass);
      end
      env.drain();
      env.read_counters();
    endtask
  endclass

  function automatic gmb_vec_test make_busy_test(string name, gmb_vec_env env);
    gmb_vec_busy_window_test window;
    gmb_vec_skip_behind_test skip;
    case (name)
      "vec_busy_window": begin
        window = new(env);
        return window;
      end
      "vec_skip_behind": begin
        skip = new(env);
        return skip;
      end
      default: return null;
    endcase
  endfunction

endpackage
