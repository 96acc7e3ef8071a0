// One vectoring buffer against a reference of its sets, order, storage and flush

module tb_vec_buffer_harness
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PART_WIDTH = VecUsPartWidth,
    parameter int unsigned USER_WIDTH = VecUsUserWidth,
    parameter bit          HAS_REF    = 1'b1,
    parameter int unsigned SEED       = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  localparam int unsigned WordWidth = 2 * PART_WIDTH;
  localparam int unsigned QueueSlots = 16;
  localparam int unsigned SetEntries = 20;
  localparam int unsigned OpenMax = 4;
  localparam int unsigned HeadLatencyMax = 40;
  localparam int unsigned FlushDropMax = 4;
  localparam int unsigned UnshownMax = 12;

  typedef logic [WordWidth-1:0] word_t;

  typedef enum int {
    CLASS_PLAIN,
    CLASS_CAND,
    CLASS_LATE
  } class_e;

  // Reference records
  class set_rec;
    int unsigned                     id;
    logic          [VecSeqWidth-1:0] index;
    gmb_vec_cfg_t                    cfg;
    bit                              open;
    gmb_vec_mask_t                   present;
    bit                              first_handed;
    longint                          opened;
    longint                          closed;
    bit                              gone;
    longint                          gone_step;
    bit                              released;
  endclass

  class sym_rec;
    int unsigned                   line;
    logic        [ USER_WIDTH-1:0] user;
    logic        [VecSeqWidth-1:0] index;
    int unsigned                   tones;
    word_t                         data       [$];
    class_e                        kind;
    set_rec                        set;
    bit                            decided;
    bit                            member;
    bit                            handed;
    bit                            freed;
    longint                        freed_step;
    bit                            released;
    longint                        show_step;
  endclass

  class job_rec;
    int unsigned                  line;
    logic        [USER_WIDTH-1:0] user;
    int unsigned                  tones;
  endclass

  logic                                                       rst_n;
  logic                                                       s_tvalid;
  logic                                                       s_tready;
  logic                [        WordWidth-1:0]                s_tdata;
  logic                [     VecLineWidth-1:0]                s_tid;
  logic                [       USER_WIDTH-1:0]                s_tuser;
  logic                                                       s_tlast;
  gmb_vec_cfg_t                                               cfg;
  gmb_vec_live_t                                              live;
  logic                                                       flush;
  logic                                                       flush_busy;
  logic                                                       flush_done;
  logic                                                       sym_valid;
  logic                                                       sym_ready;
  gmb_vec_sym_t                                               sym;
  logic                                                       rd_valid;
  logic                [     VecToneWidth-1:0]                rd_tone;
  logic                                                       rd_last;
  logic                [         VecLines-1:0][WordWidth-1:0] rd_data;
  logic                [VecFlushDropWidth-1:0]                mat_flush_drop;
  logic                                                       mat_out_idle;
  int unsigned                                                out_drain;
  gmb_vec_buf_events_t                                        events;

  gmb_vec_buffer #(
      .PART_WIDTH(PART_WIDTH),
      .USER_WIDTH(USER_WIDTH),
      .HAS_REF   (HAS_REF)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_tvalid          (s_tvalid),
      .s_tready          (s_tready),
      .s_tdata           (s_tdata),
      .s_tid             (s_tid),
      .s_tuser           (s_tuser),
      .s_tlast           (s_tlast),
      .ctl_buf_cfg       (cfg),
      .ctl_buf_live      (live),
      .ctl_buf_flush     (flush),
      .buf_ctl_flush_busy(flush_busy),
      .buf_ctl_flush_done(flush_done),
      .buf_mat_sym_valid (sym_valid),
      .mat_buf_sym_ready (sym_ready),
      .buf_mat_sym       (sym),
      .mat_buf_rd_valid  (rd_valid),
      .mat_buf_rd_tone   (rd_tone),
      .mat_buf_rd_last   (rd_last),
      .buf_mat_rd_data   (rd_data),
      .mat_buf_flush_drop(mat_flush_drop),
      .mat_buf_out_idle  (mat_out_idle),
      .buf_ctl_events    (events)
  );

  // Reference state
  sym_rec                        symbols          [       $];
  set_rec                        sets             [       $];
  longint                        step;
  bit                            last_valid;
  logic        [VecSeqWidth-1:0] last_closed;
  sym_rec                        arriving;
  int unsigned                   arriving_count;
  bit                            discarding;
  bit                            flush_busy_ref;
  int unsigned                   flush_idle;
  int unsigned                   set_serial;
  int unsigned                   expect_missing   [VecLines];
  int unsigned                   expect_late      [VecLines];
  int unsigned                   expect_size      [VecLines];
  int unsigned                   expect_flush;
  int unsigned                   seen_missing     [VecLines];
  int unsigned                   seen_late        [VecLines];
  int unsigned                   seen_size        [VecLines];
  int unsigned                   seen_flush;
  int unsigned                   head_wait;
  int unsigned                   head_wait_max;
  int unsigned                   stale_closures;
  int unsigned                   withdrawals;
  int unsigned                   seed_offset;
  int unsigned                   storage_stalls;
  int unsigned                   stall_closures;
  int unsigned                   handoffs;

  // Matrix model
  sym_rec                        current;
  bit                            reading;
  int unsigned                   read_next;
  int unsigned                   read_wait;
  word_t                         expect_data      [       3] [VecLines];
  bit                            expect_valid     [       3];
  int unsigned                   ready_percent;
  int unsigned                   read_gap_max;
  sym_rec                        unshown          [       $];
  longint                        show_last;
  int unsigned                   show_min;
  int unsigned                   show_max;
  bit                            current_set_last;
  bit                            abort;
  int unsigned                   killed;
  int unsigned                   matrix_drops;
  int unsigned                   early_lasts;
  int unsigned                   early_plain;
  int unsigned                   early_member;
  int unsigned                   early_set_last;
  int unsigned                   due_flushes      [       2];
  logic                          offer_q_last;
  int unsigned                   discard_drops;

  // Stimulus
  job_rec                        jobs             [       $];
  job_rec                        driving;
  int unsigned                   drive_tone;
  int unsigned                   valid_percent;
  int unsigned                   valid_every;
  int unsigned                   queue_refusals;

  function automatic void fail(input string message);
    error_count++;
    $display("tb_vec_buffer[%0d/%0d] cycle %0d: %s", PART_WIDTH, SEED, step, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    check_count++;
    if (!condition) fail(message);
  endfunction

  function automatic bit is_newer(input logic [VecSeqWidth-1:0] index,
                                  input logic [VecSeqWidth-1:0] reference);
    logic [VecSeqWidth-1:0] difference;
    difference = index - reference;
    return difference != 0 && difference < 16'h8000;
  endfunction

  function automatic int unsigned live_sets();
    int unsigned count = 0;
    foreach (sets[i]) if (!sets[i].released) count++;
    return count;
  endfunction

  function automatic bit table_full();
    int unsigned open_count = 0;
    foreach (sets[i]) if (!sets[i].released && sets[i].open) open_count++;
    return live_sets() >= SetEntries || open_count >= OpenMax;
  endfunction

  function automatic int unsigned live_symbols();
    int unsigned count = 0;
    foreach (symbols[i]) if (!symbols[i].released) count++;
    return count;
  endfunction

  function automatic int unsigned area_used(input int unsigned line);
    int unsigned used = 0;
    foreach (symbols[i]) begin
      if (!symbols[i].released && symbols[i].line == line) used += symbols[i].data.size();
    end
    return used;
  endfunction

  function automatic sym_rec head_symbol();
    foreach (symbols[i]) if (!symbols[i].handed) return symbols[i];
    return null;
  endfunction

  function automatic set_rec open_set(input logic [VecSeqWidth-1:0] index);
    foreach (sets[i])
    if (!sets[i].released && sets[i].open && sets[i].index == index) return sets[i];
    return null;
  endfunction

  function automatic bit is_reference(input logic [USER_WIDTH-1:0] user);
    if (HAS_REF) return user[USER_WIDTH-1];
    return 1'b0;
  endfunction

  function automatic sym_rec member_of(input set_rec set, input int unsigned line);
    foreach (symbols[i]) begin
      if (symbols[i].member && symbols[i].set == set && symbols[i].line == line) return symbols[i];
    end
    return null;
  endfunction

  // Forget everything, as the drop of a flush or a reset does
  function automatic void clear_reference();
    symbols.delete();
    sets.delete();
    last_valid = 1'b0;
    arriving = null;
    current = null;
    reading = 1'b0;
    abort = 1'b0;
  endfunction

  // One cycle of the reference, judged on the values before the edge
  task automatic reference_step();
    bit                            first;
    bit                            store;
    bit                            stall;
    bit                            opens;
    class_e                        kind;
    set_rec                        hit;
    set_rec                        join_set;
    sym_rec                        head;
    int unsigned                   line;
    logic        [VecSeqWidth-1:0] index;
    set_rec                        closers        [       $];
    set_rec                        newest;
    bit                            released_line  [VecLines];
    sym_rec                        start_arriving;

    start_arriving = arriving;
    line = s_tid;
    first = (arriving == null);
    store = first || arriving_count < VecTonesMax;
    index = s_tuser[VecSeqWidth-1:0] - live.set_offset[line];

    // First tone classification
    kind = CLASS_PLAIN;
    opens = 1'b0;
    hit = open_set(index);
    if (first && !is_reference(
            s_tuser
        ) && ((hit != null) ? hit.cfg.vec_mask[line] : cfg.vec_mask[line])) begin
      if (last_valid && !is_newer(index, last_closed)) kind = CLASS_LATE;
      else if (hit != null) kind = hit.present[line] ? CLASS_LATE : CLASS_CAND;
      else begin
        kind  = CLASS_CAND;
        opens = 1'b1;
      end
    end

    // The entries must outlast the slots and the open sets
    if (first && live_symbols() < QueueSlots) begin
      check(live_sets() < SetEntries, "set entries ran out while a slot was free");
    end

    // Storage stall
    stall = (store && area_used(line) >= VecAreaTones) ||
        (first && (live_symbols() >= QueueSlots || (opens && table_full())));

    check(flush_busy == flush_busy_ref, "flush busy differs from the reference");
    if (s_tvalid) begin
      if (discarding) begin
        check(s_tready, "a discarded tone was refused");
      end else if (flush_busy_ref) begin
        check(!s_tready, "a tone was taken during a flush");
      end else if (stall) begin
        check(!s_tready, "a tone was taken that has no storage");
      end else if (!s_tready) begin
        queue_refusals++;
      end
    end

    // Stall closure of the head's set
    head = head_symbol();
    if (s_tvalid && !discarding && !flush_busy_ref && stall) begin
      storage_stalls++;
      if (head != null && head.member && head.set.open && !reading) begin
        closers.push_back(head.set);
        stall_closures++;
      end else if (first && opens && table_full() && !reading) begin
        set_rec oldest;
        oldest = null;
        foreach (sets[i]) begin
          if (!sets[i].released && sets[i].open && (oldest == null || is_newer(
                  oldest.index, sets[i].index
              )))
            oldest = sets[i];
        end
        if (oldest != null && oldest.present == 0) begin
          closers.push_back(oldest);
          stale_closures++;
        end
      end
    end

    // Accepted tone
    join_set = null;
    if (s_tvalid && s_tready && discarding) begin
      if (s_tlast) discarding = 1'b0;
    end else if (s_tvalid && s_tready) begin
      if (first) begin
        arriving = new;
        arriving.line = line;
        arriving.user = s_tuser;
        arriving.index = index;
        arriving.kind = kind;
        if (opens) begin
          hit = new;
          hit.id = set_serial++;
          hit.index = index;
          hit.cfg = cfg;
          hit.open = 1'b1;
          hit.present = '0;
          hit.opened = step;
          sets.push_back(hit);
        end
        arriving.set   = (kind == CLASS_CAND) ? hit : null;
        arriving_count = 0;
        symbols.push_back(arriving);
      end
      if (store) arriving.data.push_back(s_tdata);
      arriving_count++;
      if (s_tlast) begin
        bit cut;
        bit size_ok;
        cut = arriving_count > VecTonesMax;
        arriving.tones = cut ? VecTonesMax : arriving_count;
        arriving.decided = 1'b1;
        size_ok = 1'b0;
        if (arriving.kind == CLASS_CAND) begin
          size_ok = arriving_count == (1 << (arriving.set.cfg.log2n - 1));
          if (arriving.set.open && size_ok) begin
            arriving.member = 1'b1;
            arriving.set.present[line] = 1'b1;
            join_set = arriving.set;
          end
        end
        if (arriving.kind == CLASS_LATE || (arriving.kind == CLASS_CAND && !arriving.set.open))
          expect_late[line]++;
        if (cut || (arriving.kind == CLASS_CAND && arriving.set.open && !size_ok))
          expect_size[line]++;
        arriving = null;
      end
    end

    // Direct closures: completion, time-out, stall
    foreach (sets[i]) begin
      if (!sets[i].released && sets[i].open) begin
        if (sets[i].present == sets[i].cfg.vec_mask) closers.push_back(sets[i]);
        else if (live.set_timeout != 0 && step - sets[i].opened >= live.set_timeout)
          closers.push_back(sets[i]);
      end
    end

    // Closures, and the last closed index, which never moves back
    if (closers.size() != 0) begin
      newest = closers[0];
      foreach (closers[i]) if (is_newer(closers[i].index, newest.index)) newest = closers[i];
      foreach (closers[i]) begin
        if (closers[i].open) begin
          closers[i].open   = 1'b0;
          closers[i].closed = step;
          for (int unsigned l = 0; l < VecLines; l++) begin
            if (closers[i].cfg.vec_mask[l] && !closers[i].present[l]) expect_missing[l]++;
          end
        end
      end
      if (!last_valid || is_newer(newest.index, last_closed)) last_closed = newest.index;
      last_valid = 1'b1;
    end

    // Storage freed at the last read, given back one symbol per line and cycle
    for (int unsigned l = 0; l < VecLines; l++) released_line[l] = 1'b0;
    foreach (symbols[i]) begin
      sym_rec entry = symbols[i];
      if (!entry.released && !released_line[entry.line]) begin
        released_line[entry.line] = 1'b1;
        if (entry.freed && entry.freed_step < step) entry.released = 1'b1;
      end
    end

    // Set entries given back, unless the symbol arriving since an earlier
    // cycle still names them
    foreach (sets[i]) begin
      set_rec entry = sets[i];
      if (!entry.released && !entry.open && entry.closed < step
          && !(start_arriving != null && start_arriving.set == entry)
          && (entry.present == 0 || (entry.gone && entry.gone_step < step))) begin
        entry.released = 1'b1;
      end
    end
  endtask

  // Clean the reference lists of what is gone for good
  function automatic void prune();
    while (symbols.size() != 0 && symbols[0].released) void'(symbols.pop_front());
    while (sets.size() != 0 && sets[0].released) void'(sets.pop_front());
  endfunction

  // Hand-off to the matrix, after this cycle's reads
  task automatic handoff_step();
    sym_rec head;
    head = head_symbol();
    if (sym_valid && sym_ready) begin
      handoffs++;
      check(!reading, "hand-off while the matrix still reads");
      if (head == null) begin
        fail("hand-off with no symbol waiting");
      end else begin
        bit set_last;
        check(head.decided, "hand-off before the last tone");
        check(sym.line == head.line, "hand-off line");
        check(sym.user == VecUsUserWidth'(head.user), "hand-off user");
        check(sym.tones == head.tones, "hand-off tone count");
        check(sym.in_set == head.member, "hand-off membership");
        check(sym.set_index == head.index, "hand-off set index");
        if (head.member) begin
          check(head.set.closed < step && !head.set.open, "member handed before its set closed");
          set_last = 1'b1;
          foreach (symbols[i]) begin
            if (symbols[i] != head && symbols[i].member && symbols[i].set == head.set
                && !symbols[i].handed)
              set_last = 1'b0;
          end
          check(sym.present == head.set.present, "hand-off present mask");
          check(sym.complete == (head.set.present == head.set.cfg.vec_mask), "hand-off complete");
          check(sym.set_first == !head.set.first_handed, "hand-off first member");
          check(sym.set_last == set_last, "hand-off last member");
          check(sym.cfg == head.set.cfg, "hand-off configuration");
          head.set.first_handed = 1'b1;
        end
        head.handed = 1'b1;
        head.show_step = step + show_min + $urandom_range(show_max - show_min);
        if (head.show_step <= show_last) head.show_step = show_last + 1;
        show_last = head.show_step;
        unshown.push_back(head);
        current_set_last = sym.set_last;
        current = head;
        reading = 1'b1;
        read_next = 0;
        read_wait = 1 + $urandom_range(3);
      end
    end

  endtask

  // Matrix reads as sampled, and the frees that their last read starts
  task automatic matrix_step();
    expect_valid[2] = expect_valid[1];
    expect_data[2]  = expect_data[1];
    expect_valid[1] = expect_valid[0];
    expect_data[1]  = expect_data[0];
    expect_valid[0] = 1'b0;

    if (expect_valid[2]) begin
      for (int unsigned l = 0; l < VecLines; l++) begin
        check(rd_data[l] == expect_data[2][l], $sformatf("read data of line %0d", l));
      end
    end

    if (rd_valid) begin
      if (current == null) begin
        fail("read with no symbol handed");
        return;
      end
      expect_valid[0] = 1'b1;
      for (int unsigned l = 0; l < VecLines; l++) begin
        sym_rec source;
        source = null;
        if (current.member) begin
          if (current.set.present[l]) source = member_of(current.set, l);
        end else if (current.line == l) begin
          source = current;
        end
        expect_data[0][l] = (source == null) ? '0 : source.data[rd_tone];
        check(source == null || !source.released, "read of storage already given back");
      end
      if (rd_last) begin
        reading = 1'b0;
        if (rd_tone + 1 != current.tones) begin
          check(flush_busy_ref || flush, "early last read with no flush command");
          early_lasts++;
          if (!current.member) early_plain++;
          else if (current_set_last) early_set_last++;
          else early_member++;
        end
        if (!current.member) begin
          current.freed = 1'b1;
          current.freed_step = step + 1;
        end else begin
          bit set_last = 1'b1;
          foreach (symbols[i]) begin
            if (symbols[i].member && symbols[i].set == current.set && !symbols[i].handed)
              set_last = 1'b0;
          end
          if (set_last) begin
            foreach (symbols[i]) begin
              if (symbols[i].member && symbols[i].set == current.set) begin
                symbols[i].freed = 1'b1;
                symbols[i].freed_step = step + 1;
              end
            end
            current.set.gone = 1'b1;
            current.set.gone_step = step + 1;
          end
        end
        current = null;
      end
    end
  endtask

  // The matrix drops every symbol it has taken and not shown before the
  // command cycle, counts them on mat_buf_flush_drop in the next cycle, and
  // ends the reads of the symbol being read if that one is among them
  task automatic matrix_flush_step();
    while (unshown.size() != 0 && unshown[0].show_step < step) void'(unshown.pop_front());
    killed = 0;
    if (flush) begin
      killed = unshown.size();
      if (killed != 0) begin
        check(killed < (1 << VecFlushDropWidth), "matrix drop count overflows its port");
        matrix_drops++;
        expect_flush += killed;
        if (reading && current != null) begin
          check(current.show_step >= step, "the symbol being read was shown but a later one not");
          abort = 1'b1;
        end
        unshown.delete();
      end
    end
  endtask

  // Flush command, busy and the drop
  task automatic flush_step();
    if (flush_done) begin
      int unsigned waiting = 0;
      check(flush_busy_ref, "flush done without a command");
      check(!sym_valid && !reading, "flush dropped while a symbol was being sent");
      check(mat_out_idle, "flush dropped while the matrix output was busy");
      foreach (symbols[i]) if (!symbols[i].handed) waiting++;
      expect_flush += waiting;
      discarding = discarding || (arriving != null);
      clear_reference();
      flush_busy_ref = 1'b0;
      flush_idle = 0;
    end else if (flush_busy_ref) begin
      if (!sym_valid && !reading && mat_out_idle) begin
        flush_idle++;
        check(flush_idle <= FlushDropMax, "flush drop late");
      end
    end else if (flush) begin
      flush_busy_ref = 1'b1;
      flush_idle = 0;
    end
  endtask

  // Head waiting although it may leave
  task automatic latency_step();
    sym_rec head;
    bit     may_leave;
    head = head_symbol();
    may_leave = head != null && head.decided && (!head.member || !head.set.open)
        && !reading && !flush_busy_ref && current == null;
    if (may_leave && !sym_valid) begin
      head_wait++;
      if (head_wait > head_wait_max) head_wait_max = head_wait;
      check(head_wait <= HeadLatencyMax, "head symbol not offered in time");
    end else begin
      head_wait = 0;
    end
  endtask

  // Reference, checks and drivers
  logic         sym_valid_last;
  gmb_vec_sym_t sym_last;
  logic         sym_ready_last;
  logic         flush_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      // The first edge is the one that resets the flops
      if (step != 0) begin
        check(!s_tready, "s_tready high in reset");
        check(!sym_valid, "symbol offered in reset");
      end
      clear_reference();
      discarding = 1'b0;
      flush_busy_ref = 1'b0;
      flush_idle = 0;
      head_wait = 0;
      for (int unsigned i = 0; i < 3; i++) expect_valid[i] = 1'b0;
      for (int unsigned l = 0; l < VecLines; l++) begin
        expect_missing[l] = 0;
        expect_late[l] = 0;
        expect_size[l] = 0;
        seen_missing[l] = 0;
        seen_late[l] = 0;
        seen_size[l] = 0;
      end
      expect_flush = 0;
      seen_flush = 0;
      sym_valid_last = 1'b0;
      unshown.delete();
      show_last = 0;
      killed = 0;
    end else begin
      if (sym_valid_last && !$isunknown(sym_valid)) begin
        if (!sym_ready_last && (flush_last || flush) && !sym_valid) withdrawals++;
        if (!sym_ready_last && !flush_last && !flush) begin
          check(sym_valid && sym == sym_last, "offered symbol changed before it was taken");
        end
      end
      if (sym_valid && !sym_valid_last) begin
        check(!flush_busy_ref, "symbol offered during a flush");
      end
      check(!(flush && sym_valid), "symbol offered in the cycle of a flush command");
      latency_step();
      reference_step();
      matrix_step();
      handoff_step();
      matrix_flush_step();
      flush_step();
      for (int unsigned l = 0; l < VecLines; l++) begin
        seen_missing[l] += events.missing[l];
        seen_late[l] += events.late[l];
        seen_size[l] += events.size[l];
      end
      seen_flush += events.flush_drop;
      prune();
      sym_valid_last = sym_valid;
      sym_last = sym;
    end
    sym_ready_last = sym_ready;
    flush_last = flush;
    offer_q_last = u_dut.sym_valid_q;
    if (rst_n && u_dut.drop && u_dut.in_discard_q && s_tvalid && s_tlast) discard_drops++;
    drive_step();
    step++;
  end

  // Stimulus and matrix drivers, after the reference has judged this cycle
  task automatic drive_step();
    if (s_tvalid && s_tready) begin
      drive_tone++;
      if (drive_tone == driving.tones) driving = null;
    end
    if (!(s_tvalid && !s_tready)) begin
      if (driving == null && jobs.size() != 0) begin
        driving = jobs.pop_front();
        drive_tone = 0;
      end
      if (driving != null && ((valid_every != 0) ? (step % valid_every == 0) : ($urandom_range(
              99
          ) < valid_percent))) begin
        s_tvalid <= 1'b1;
        s_tdata <= WordWidth'({$urandom, $urandom, $urandom});
        s_tid <= VecLineWidth'(driving.line);
        s_tuser <= driving.user;
        s_tlast <= (drive_tone + 1 == driving.tones);
      end else begin
        s_tvalid <= 1'b0;
        s_tdata  <= 'x;
        s_tlast  <= 1'b0;
      end
    end

    if (!rst_n) begin
      rd_valid       <= 1'b0;
      rd_last        <= 1'b0;
      sym_ready      <= 1'b0;
      mat_flush_drop <= '0;
      mat_out_idle   <= 1'b1;
      out_drain      <= 0;
    end else begin
      bit room;

      // The matrix's pipeline and output drain for a while after its last
      // read and after its last unshown symbol
      if (reading || unshown.size() != 0) begin
        mat_out_idle <= 1'b0;
        out_drain    <= $urandom_range(24);
      end else if (out_drain != 0) begin
        mat_out_idle <= 1'b0;
        out_drain    <= out_drain - 1;
      end else begin
        mat_out_idle <= 1'b1;
      end

      // Like the matrix, take the next symbol at the last read at the
      // earliest, and hold off while its output has many symbols unshown
      room = unshown.size() < UnshownMax;
      mat_flush_drop <= VecFlushDropWidth'(killed);
      sym_ready <= !reading && room && ($urandom_range(99) < ready_percent);
      rd_valid <= 1'b0;
      rd_last <= 1'b0;
      if (reading && current != null && read_next < current.tones) begin
        if (read_wait == 0) begin
          rd_valid <= 1'b1;
          rd_tone  <= VecToneWidth'(read_next);
          rd_last  <= abort || (read_next + 1 == current.tones);
          if (abort || read_next + 1 == current.tones) begin
            sym_ready <= room && ($urandom_range(99) < ready_percent);
          end
          abort = 1'b0;
          read_next++;
          read_wait = 1 + $urandom_range(read_gap_max);
        end else begin
          read_wait--;
        end
      end
    end
  endtask

  // Test phases
  logic [VecSeqWidth-1:0] offsets[VecLines];

  task automatic edge_after();
    @(posedge clk);
    #1;
  endtask

  task automatic push_job(input int unsigned line, input int unsigned set_number,
                          input int unsigned tones, input bit reference);
    job_rec job = new;
    logic [VecSeqWidth-1:0] seq;
    seq = VecSeqWidth'(set_number) + offsets[line];
    job.line = line;
    job.tones = tones;
    job.user = USER_WIDTH'(seq);
    if (USER_WIDTH > VecSeqWidth) begin
      job.user = job.user | (USER_WIDTH'($urandom_range(15)) << VecSeqWidth);
    end
    if (HAS_REF && reference) job.user[USER_WIDTH-1] = 1'b1;
    jobs.push_back(job);
  endtask

  function automatic gmb_vec_cfg_t random_cfg(input gmb_vec_mask_t mask, input int unsigned log2n);
    gmb_vec_cfg_t value;
    value = gmb_vec_cfg_t'({$urandom, $urandom, $urandom});
    value.vec_mask = mask;
    value.log2n = VecLog2nWidth'(log2n);
    return value;
  endfunction

  task automatic wait_idle(input string phase);
    longint start;
    logic [VecTimeoutWidth-1:0] saved;
    start = step;
    while (jobs.size() != 0 || driving != null || arriving != null) begin
      edge_after();
      if (step - start > 2000000) begin
        fail({phase, ": input did not drain"});
        break;
      end
    end
    saved = live.set_timeout;
    live.set_timeout = 64;
    while (!(jobs.size() == 0 && driving == null && head_symbol() == null && !reading
             && !flush_busy_ref && arriving == null && !sym_valid)) begin
      edge_after();
      if (step - start > 2000000) begin
        fail({phase, ": buffer did not drain"});
        break;
      end
    end
    repeat (64) edge_after();
    live.set_timeout = saved;
  endtask

  task automatic compare_events(input string phase);
    $display("tb_vec_buffer[%0d] phase %s ends at cycle %0d, %0d stall closures so far",
             PART_WIDTH, phase, step, stall_closures);
    for (int unsigned l = 0; l < VecLines; l++) begin
      check(
          seen_missing[l] == expect_missing[l], $sformatf(
          "%s: MISSING of line %0d %0d, expected %0d", phase, l, seen_missing[l], expect_missing[l]
          ));
      check(seen_late[l] == expect_late[l], $sformatf(
            "%s: LATE of line %0d %0d, expected %0d", phase, l, seen_late[l], expect_late[l]));
      check(seen_size[l] == expect_size[l], $sformatf(
            "%s: SIZE of line %0d %0d, expected %0d", phase, l, seen_size[l], expect_size[l]));
    end
    check(seen_flush == expect_flush, $sformatf(
          "%s: FLUSH_DROP %0d, expected %0d", phase, seen_flush, expect_flush));
  endtask

  // Random sets: every line of the mask sends its symbol unless it goes
  // missing, some symbols have the wrong size or come twice, and the lines
  // drift apart by up to skew sets
  task automatic random_sets(input int unsigned first_set, input int unsigned count,
                             input gmb_vec_mask_t mask, input int unsigned log2n,
                             input int unsigned skew, input int unsigned percent_odd);
    job_rec lists[VecLines][$];
    int unsigned progress[VecLines];
    int unsigned half;
    half = 1 << (log2n - 1);
    for (int unsigned l = 0; l < VecLines; l++) begin
      progress[l] = 0;
      for (int unsigned set_number = first_set; set_number < first_set + count; set_number++) begin
        int unsigned roll;
        roll = $urandom_range(99);
        if (!mask[l]) begin
          push_list(lists[l], l, set_number, 1 + $urandom_range(300), 1'b0);
        end else if (roll < percent_odd) begin
          case ($urandom_range(
              4
          ))
            0: ;
            1: push_list(lists[l], l, set_number, half + 1 - 2 * $urandom_range(1), 1'b0);
            2: begin
              push_list(lists[l], l, set_number, half, 1'b0);
              push_list(lists[l], l, set_number, half, 1'b0);
            end
            3: begin
              push_list(lists[l], l, set_number, half, 1'b1);
              push_list(lists[l], l, set_number, half, 1'b0);
            end
            default: begin
              push_list(lists[l], l, set_number, half, 1'b0);
              if (set_number > first_set + 2) push_list(lists[l], l, set_number - 2, half, 1'b0);
            end
          endcase
        end else begin
          push_list(lists[l], l, set_number, half, 1'b0);
        end
      end
    end
    forever begin
      int unsigned lowest;
      int unsigned pick;
      bit any;
      any = 1'b0;
      lowest = '1;
      for (int unsigned l = 0; l < VecLines; l++) begin
        if (lists[l].size() != 0) begin
          any = 1'b1;
          if (progress[l] < lowest) lowest = progress[l];
        end
      end
      if (!any) break;
      do
      pick = $urandom_range(VecLines - 1);
      while (lists[pick].size() == 0 || progress[pick] > lowest + skew);
      jobs.push_back(lists[pick].pop_front());
      progress[pick]++;
    end
  endtask

  task automatic push_list(inout job_rec list[$], input int unsigned line,
                           input int unsigned set_number, input int unsigned tones,
                           input bit reference);
    push_job(line, set_number, tones, reference);
    list.push_back(jobs.pop_back());
  endtask

  task automatic wait_jobs();
    while (jobs.size() != 0 || driving != null) edge_after();
  endtask

  initial begin
    done = 1'b0;
    error_count = 0;
    check_count = 0;
    step = 0;
    set_serial = 0;
    // +SEED=n moves both harnesses to other random streams
    if (!$value$plusargs("SEED=%d", seed_offset)) seed_offset = 0;
    void'($urandom(SEED + 1000 * seed_offset));
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tid = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    flush = 1'b0;
    sym_ready = 1'b0;
    rd_valid = 1'b0;
    rd_tone = '0;
    rd_last = 1'b0;
    valid_percent = 80;
    valid_every = 0;
    queue_refusals = 0;
    head_wait_max = 0;
    stale_closures = 0;
    withdrawals = 0;
    ready_percent = 80;
    read_gap_max = 1;
    show_min = 2;
    show_max = 20;
    matrix_drops = 0;
    early_lasts = 0;
    early_plain = 0;
    early_member = 0;
    early_set_last = 0;
    due_flushes = '{0, 0};
    discard_drops = 0;
    live = gmb_vec_live_t'({$urandom, $urandom, $urandom, $urandom});
    live.set_timeout = '0;
    for (int unsigned l = 0; l < VecLines; l++) begin
      offsets[l] = VecSeqWidth'($urandom);
      live.set_offset[l] = offsets[l];
    end
    cfg = random_cfg(4'hF, 9);
    repeat (4) edge_after();
    rst_n = 1'b1;
    repeat (2) edge_after();

    // Complete sets, lines in step
    random_sets(10, 8, 4'hF, 9, 0, 0);
    wait_idle("in step");
    compare_events("in step");

    // Lines out of step, missing, late, duplicate, wrong size, time-out
    cfg = random_cfg(4'b1011, 9);
    live.set_timeout = 3000;
    read_gap_max = 2;
    ready_percent = 50;
    random_sets(30, 16, 4'b1011, 9, 2, 25);
    wait_idle("mixed");
    compare_events("mixed");
    $display("tb_vec_buffer[%0d] mixed: MISSING %p, LATE %p, SIZE %p", PART_WIDTH, expect_missing,
             expect_late, expect_size);
    check(expect_missing.sum() != 0 && expect_late.sum() != 0,
          "mixed traffic raised no MISSING or LATE");

    // Queue full while the head's set waits
    cfg = random_cfg(4'b0011, 9);
    live.set_timeout = 0;
    ready_percent = 80;
    push_job(0, 60, 256, 1'b0);
    for (int unsigned i = 0; i < 17; i++) push_job(3, i, 2, 1'b0);
    push_job(1, 60, 256, 1'b0);
    random_sets(61, 3, 4'b0011, 9, 0, 0);
    wait_idle("queue full");
    compare_events("queue full");

    // Set table full
    for (int unsigned i = 0; i < 6; i++) push_job(0, 70 + i, 256, 1'b0);
    for (int unsigned i = 0; i < 6; i++) push_job(1, 70 + i, 256, 1'b0);
    wait_idle("set table full");
    compare_events("set table full");

    // Complete sets of one member pile up behind a slow matrix and must not
    // stall the first tone of a plain symbol or of a new set
    cfg = random_cfg(4'b0001, 9);
    ready_percent = 0;
    for (int unsigned i = 0; i < 12; i++) begin
      push_job(0, 80 + i, 256, 1'b0);
      if (i % 4 == 3) push_job(2, 90 + i, 3, 1'b0);
    end
    begin
      longint limit;
      limit = step + 20000;
      while ((jobs.size() != 0 || driving != null) && step < limit) edge_after();
      check(jobs.size() == 0 && driving == null,
            "closed sets: the input stalled with slots free and no set open");
    end
    ready_percent = 80;
    wait_idle("closed sets");
    compare_events("closed sets");

    // Only one line of four sends, so each set leaves when a later first
    // tone finds four sets open
    cfg = random_cfg(4'hF, 9);
    for (int unsigned i = 0; i < 12; i++) push_job(0, 600 + i, 256, 1'b0);
    wait_idle("one line");
    compare_events("one line");
    cfg = random_cfg(4'b0011, 9);

    // Area full at the largest N
    cfg = random_cfg(4'b0011, 13);
    push_job(0, 80, 4096, 1'b0);
    push_job(0, 81, 4096, 1'b0);
    push_job(0, 82, 4096, 1'b0);
    push_job(1, 80, 4096, 1'b0);
    push_job(1, 81, 4096, 1'b0);
    push_job(1, 82, 4096, 1'b0);
    wait_idle("area full");
    compare_events("area full");

    // Symbols over 4,096 tones are cut
    cfg = random_cfg(4'b0001, 13);
    push_job(2, 90, 4100, 1'b0);
    push_job(0, 90, 4100, 1'b0);
    push_job(0, 91, 4096, 1'b0);
    wait_idle("cut");
    compare_events("cut");
    check(expect_size[0] != 0 && expect_size[2] != 0, "no SIZE for the cut symbols");

    // Configuration written while sets are open
    cfg = random_cfg(4'hF, 9);
    live.set_timeout = 4000;
    fork
      random_sets(100, 12, 4'hF, 9, 2, 10);
      repeat (6) begin
        repeat (1500 + $urandom_range(1500)) edge_after();
        cfg = random_cfg(4'hF & ~(4'b1 << $urandom_range(3)), 9);
        repeat (800) edge_after();
        cfg = random_cfg(4'hF, 9);
      end
    join
    wait_idle("configuration");
    compare_events("configuration");

    // Flush in mid-traffic, with a second command during the first
    cfg = random_cfg(4'b0111, 9);
    for (int unsigned round = 0; round < 4; round++) begin
      random_sets(200 + 20 * round, 6, 4'b0111, 9, 1, 20);
      repeat (500 + $urandom_range(3000)) edge_after();
      flush = 1'b1;
      edge_after();
      flush = 1'b0;
      repeat ($urandom_range(3)) edge_after();
      flush = 1'b1;
      edge_after();
      flush = 1'b0;
      wait_jobs();
      wait_idle("flush");
    end
    compare_events("flush");
    check(expect_flush != 0, "no symbol dropped by the flushes");

    // Flush command at the last read of a set member while the next member
    // is offered and the matrix is ready, so it must not be taken
    ready_percent = 100;
    for (int unsigned round = 0; round < 2; round++) begin
      longint limit;
      random_sets(300 + 10 * round, 4, 4'b0111, 9, 0, 0);
      limit = step + 200000;
      while (!(rd_valid && rd_last && sym_valid) && step < limit) edge_after();
      check(step < limit, "no last read with a symbol offered");
      flush = 1'b1;
      edge_after();
      flush = 1'b0;
      wait_jobs();
      wait_idle("flush at last read");
    end
    compare_events("flush at last read");

    // Flush command in the cycle after the head becomes due, so the offer
    // registered in that cycle is withdrawn at once. The command is swept over
    // the cycles after the last tone, for a plain head and a set's first member.
    cfg = random_cfg(4'b0011, 9);
    live.set_timeout = 0;
    for (int unsigned member = 0; member < 2; member++) begin
      for (int unsigned offset = 0; offset < 8; offset++) begin
        if (member != 0) begin
          push_job(0, 320 + offset, 256, 1'b0);
          push_job(1, 320 + offset, 256, 1'b0);
        end else begin
          push_job(3, 320 + offset, 1 + $urandom_range(4), 1'b0);
        end
        wait_jobs();
        repeat (offset) edge_after();
        flush = 1'b1;
        if (u_dut.sym_valid_q && !offer_q_last) due_flushes[member]++;
        edge_after();
        flush = 1'b0;
        wait_idle("flush after head due");
      end
    end
    compare_events("flush after head due");
    $display("tb_vec_buffer[%0d] flush after head due: %p plain and member heads withdrawn",
             PART_WIDTH, due_flushes);
    check(due_flushes[0] != 0 && due_flushes[1] != 0,
          "no command met the cycle after a head became due");

    // Early last reads: a command while the matrix reads a symbol it has not
    // shown, which is a plain symbol, a set member or a set's last member
    cfg = random_cfg(4'b0111, 9);
    show_min = 600;
    show_max = 800;
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned kind;
      int unsigned at;
      longint limit;
      kind = round % 3;
      if (kind == 0) push_job(3, 340 + round, 200 + $urandom_range(100), 1'b0);
      else random_sets(340 + 2 * round, 2, 4'b0111, 9, 0, 0);
      at = $urandom_range(40);
      limit = step + 200000;
      while (!(reading && current != null && read_next > at && read_next + 2 < current.tones
               && current.member == (kind != 0) && current_set_last == (kind == 2))
             && step < limit) begin
        edge_after();
      end
      check(step < limit, "early last: the matrix never read the wanted symbol");
      flush = 1'b1;
      edge_after();
      flush = 1'b0;
      wait_jobs();
      wait_idle("early last");
    end
    compare_events("early last");
    $display(
        "tb_vec_buffer[%0d] early last: %0d reads ended early (%0d plain, %0d member, %0d last)",
        PART_WIDTH, early_lasts, early_plain, early_member, early_set_last);
    $display("tb_vec_buffer[%0d] early last: %0d nonzero matrix drop counts", PART_WIDTH,
             matrix_drops);
    check(early_plain != 0 && early_member != 0 && early_set_last != 0,
          "early last: a kind of symbol was never ended early");
    show_min = 2;
    show_max = 20;

    // A second flush whose drop meets the TLAST of the symbol that is still
    // discarded after the first, swept over the last beats
    cfg = random_cfg(4'b0011, 9);
    valid_percent = 100;
    for (int unsigned offset = 0; offset < 4; offset++) begin
      job_rec long_job;
      push_job(3, 360 + offset, 600, 1'b0);
      long_job = jobs[$];
      push_job(3, 370 + offset, 1 + $urandom_range(8), 1'b0);
      while (!(driving == long_job && drive_tone > 100)) edge_after();
      flush = 1'b1;
      edge_after();
      flush = 1'b0;
      while (!(driving == long_job && drive_tone + offset + 1 >= long_job.tones)) edge_after();
      flush = 1'b1;
      edge_after();
      flush = 1'b0;
      wait_jobs();
      wait_idle("second drop at the discarded TLAST");
    end
    compare_events("second drop at the discarded TLAST");
    check(discard_drops != 0, "no drop met the TLAST of a discarded symbol");
    valid_percent = 80;
    ready_percent = 80;

    // Sustained rate at N = 8,192: one tone every two cycles in, one read
    // every two cycles, and no refusal other than for area
    begin
      longint      rate_start;
      int unsigned refusals_before;
      cfg = random_cfg(4'hF, 13);
      live.set_timeout = 0;
      ready_percent = 100;
      read_gap_max = 0;
      valid_every = 2;
      refusals_before = queue_refusals;
      rate_start = step;
      random_sets(400, 3, 4'hF, 13, 0, 0);
      wait_jobs();
      $display("tb_vec_buffer[%0d] rate: %0d tones in %0d cycles", PART_WIDTH, 3 * 4 * 4096,
               step - rate_start);
      check(queue_refusals == refusals_before, "input refused at one tone every two cycles");
      wait_idle("rate");
      compare_events("rate");
      valid_every   = 0;
      read_gap_max  = 1;
      ready_percent = 80;
    end

    // Sets opened by symbols of the wrong size fill the table with the
    // time-out off
    cfg = random_cfg(4'b0011, 9);
    for (int unsigned i = 0; i < 6; i++) push_job(0, 500 + i, 200, 1'b0);
    random_sets(510, 2, 4'b0011, 9, 0, 0);
    wait_idle("stale sets");
    compare_events("stale sets");
    check(stale_closures >= 2, "no set closed for a full table");

    // Reset in mid-traffic, then traffic from the first cycle
    cfg = random_cfg(4'b0111, 9);
    live.set_timeout = 3000;
    random_sets(300, 6, 4'b0111, 9, 1, 20);
    repeat (2000 + $urandom_range(2000)) edge_after();
    rst_n = 1'b0;
    repeat (3) edge_after();
    jobs.delete();
    random_sets(310, 6, 4'b0111, 9, 1, 0);
    rst_n = 1'b1;
    wait_idle("reset");
    compare_events("reset");

    check(handoffs > 100, "too few symbols handed");
    check(stall_closures >= 3, "too few stall closures");
    $display(
        "tb_vec_buffer[%0d]: %0d symbols, %0d stall cycles, %0d stall closures, %0d for a full table, %0d checks",
        PART_WIDTH, handoffs, storage_stalls, stall_closures, stale_closures, check_count);
    $display("tb_vec_buffer[%0d]: %0d heads withdrawn by a flush", PART_WIDTH, withdrawals);
    $display("tb_vec_buffer[%0d]: %0d refusals for a full write queue", PART_WIDTH, queue_refusals);
    $display("tb_vec_buffer[%0d]: head offered at most %0d cycles after it may leave", PART_WIDTH,
             head_wait_max + 1);
    done = 1'b1;
  end

endmodule
