// One pilot tracker against the reference model, with framer and VCXO models

module tb_trk_harness
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned LOCK_SYMBOLS     = 110
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  import "DPI-C" function void gmb_trk_init(input int num_lines);
  import "DPI-C" function void gmb_trk_config(
    input int line,
    input int enable,
    input int track
  );
  import "DPI-C" function void gmb_trk_frame(
    input int line,
    input int log2n
  );
  import "DPI-C" function int gmb_trk_write(
    input int line,
    input int word,
    input int value
  );
  import "DPI-C" function int gmb_trk_read(
    input  int line,
    input  int word,
    output int err
  );
  import "DPI-C" function int gmb_trk_sample(
    input int line,
    input int log2n,
    input int pos,
    input int flags,
    input int seq,
    input int gen,
    input int epoch,
    input int value
  );
  import "DPI-C" function int gmb_trk_word(input int line);
  import "DPI-C" function int gmb_trk_slope(input int line);
  import "DPI-C" function int gmb_trk_symbols(input int line);
  import "DPI-C" function int gmb_trk_gear(input int line);
  import "DPI-C" function int gmb_trk_errors();
  import "DPI-C" function void gmb_trk_gains(
    input int line,
    input int log2n,
    input int ce
  );
  import "DPI-C" function void gmb_trk_line_config(
    input int  line,
    input int  log2n,
    input int  ce,
    input real offset_ppm,
    input real snr_db,
    input int  seed
  );
  import "DPI-C" function void gmb_trk_line_pilot(
    input int  line,
    input int  pilot,
    input int  k,
    input real amplitude,
    input real phase
  );
  import "DPI-C" function void gmb_trk_line_word(
    input int line,
    input int word
  );
  import "DPI-C" function int gmb_trk_line_next(input int line);
  import "DPI-C" function real gmb_trk_line_time(input int line);
  import "DPI-C" function void gmb_trk_meter_reset(input int line);
  import "DPI-C" function void gmb_trk_meter_symbol(
    input int  line,
    input real first_time,
    input real last_time,
    input int  moves
  );
  import "DPI-C" function void gmb_trk_meter_result(
    input  int  line,
    output int  lock_symbols,
    output int  count,
    output real rms_error,
    output real mean_error,
    output int  lost
  );

  localparam int unsigned BeatCycles = 11;
  localparam int unsigned JobCycles = 1000;
  localparam int unsigned StrobeTimeout = 4000;
  localparam int ErrorsShown = 20;
  localparam real PilotAmplitude = 524288.0;
  localparam real FullScale = 8388607.0;
  localparam real NoNoise = 1000.0;
  localparam int LockTarget = 100;
  localparam real PhaseTarget = 0.01;

  // Model tag bits and outputs
  localparam int TagPeriodStart = 1 << 0;
  localparam int TagKeep = 1 << 1;
  localparam int TagFirstKept = 1 << 2;
  localparam int TagLastKept = 1 << 3;
  localparam int TagEvSlip = 1 << 4;
  localparam int TagEvStuff = 1 << 5;
  localparam int TagEvStuffRefused = 1 << 6;
  localparam int TagEvOffset = 1 << 7;
  localparam int TagEvBank = 1 << 8;
  localparam int TagEvFrame = 1 << 9;
  localparam int OutUpdate = 1 << 0;
  localparam int OutSlip = 1 << 1;
  localparam int OutStuff = 1 << 2;
  localparam int OutLock = 1 << 3;
  localparam int OutLockLost = 1 << 4;

  // Event counters, tracker and model
  typedef struct {
    int updates;
    int slips;
    int stuffs;
    int locks;
    int losses;
  } events_t;

  // Scripted events of line 0: tag events at the period start of a symbol,
  // register writes halfway through it, and requests that the framer drops
  // from that symbol on, for as many symbols as the value says
  typedef enum int {
    ScriptBank,
    ScriptOffset,
    ScriptFrame,
    ScriptPilot,
    ScriptLossThresh,
    ScriptDrop
  } script_e;

  localparam int ScriptMax = 8;
  localparam int AnyGear = -1;

  typedef struct {
    int word;
    int value;
  } script_write_t;

  // Registers checked after every update
  localparam int CheckedWords[17] = '{
      RegStatus,
      RegTiming,
      RegFreq,
      RegWord,
      RegPhase0,
      RegPhase0 + 1,
      RegError0,
      RegError0 + 1,
      RegSymbols,
      RegBin0,
      RegBin0 + 1,
      RegBin0 + 2,
      RegBin0 + 3,
      RegBin0 + 4,
      RegBin0 + 5,
      RegBin0 + 6,
      RegBin0 + 7
  };
  // Pending bits may change at a period start between the update and the read
  localparam logic [31:0] StatusPendingBits = 32'h30;

  logic                                           rst_n;
  logic                                           teq_buf_valid;
  gmb_teq_beat_t                                  teq_buf_beat;
  gmb_line_cfg_t   [NUM_LINES-1:0]                ctl_line_cfg;
  gmb_frm_status_t [NUM_LINES-1:0]                tim_ctl_status;
  logic                                           ctl_trk_tbl_valid;
  gmb_tbl_req_t                                   ctl_tbl_req;
  logic                                           trk_ctl_tbl_ack;
  gmb_tbl_rsp_t                                   trk_ctl_tbl_rsp;
  logic            [NUM_LINES-1:0]                trk_ctl_slip;
  logic            [NUM_LINES-1:0]                trk_ctl_stuff;
  logic            [NUM_LINES-1:0][         31:0] trk_ctl_slope;
  logic            [NUM_LINES-1:0][VcxoWidth-1:0] trk_ctl_vcxo_word;
  logic            [NUM_LINES-1:0]                trk_ctl_vcxo_update;
  logic            [NUM_LINES-1:0]                trk_ctl_lock;
  logic            [NUM_LINES-1:0]                trk_ctl_lock_lost;

  gmb_trk #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .teq_buf_valid      (teq_buf_valid),
      .teq_buf_beat       (teq_buf_beat),
      .ctl_line_cfg       (ctl_line_cfg),
      .tim_ctl_status     (tim_ctl_status),
      .ctl_trk_tbl_valid  (ctl_trk_tbl_valid),
      .ctl_tbl_req        (ctl_tbl_req),
      .trk_ctl_tbl_ack    (trk_ctl_tbl_ack),
      .trk_ctl_tbl_rsp    (trk_ctl_tbl_rsp),
      .trk_ctl_slip       (trk_ctl_slip),
      .trk_ctl_stuff      (trk_ctl_stuff),
      .trk_ctl_slope      (trk_ctl_slope),
      .trk_ctl_vcxo_word  (trk_ctl_vcxo_word),
      .trk_ctl_vcxo_update(trk_ctl_vcxo_update),
      .trk_ctl_lock       (trk_ctl_lock),
      .trk_ctl_lock_lost  (trk_ctl_lock_lost)
  );

  // Framer timing state of each line
  int            frame_log2n      [NUM_LINES];
  int            frame_ce         [NUM_LINES];
  int            frame_pos        [NUM_LINES];
  int            frame_discard    [NUM_LINES];
  int            frame_seq        [NUM_LINES];
  int            frame_flags      [NUM_LINES];
  int            frame_request    [NUM_LINES];
  int            frame_symbols    [NUM_LINES];
  int            frame_moves      [NUM_LINES];
  int            frame_refused    [NUM_LINES];
  int            frame_dropped    [NUM_LINES];
  real           frame_first_time [NUM_LINES];

  events_t       dut_events       [NUM_LINES];
  events_t       model_events     [NUM_LINES];
  int            read_lines       [        $];
  script_write_t script_writes    [        $];
  int            script_count;
  int            script_symbol    [ScriptMax];
  script_e       script_action    [ScriptMax];
  int            script_value     [ScriptMax];
  int            script_gear      [ScriptMax];
  int            expected_words   [NUM_LINES] [$size(CheckedWords)];
  bit            access_busy;
  bit            monitor_on;
  bit            free_running;
  int            lock_run_symbols;
  string         case_filter;
  int            errors_shown;
  string         case_name;
  int            case_errors;

  function automatic void fail(input string message);
    error_count++;
    case_errors++;
    if (case_errors <= errors_shown) $display("trk ERROR %s: %s", case_name, message);
  endfunction

  function automatic void check(input bit ok, input string message);
    check_count++;
    if (!ok) fail(message);
  endfunction

  // Register access through the table port
  task automatic table_access(input int line, input int word, input bit write,
                              input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    int waited;
    ctl_tbl_req <= '{
        write: write,
        line: LineWidth'(line),
        entry: TableAddrWidth'(word),
        wdata: TableDataWidth'(wdata)
    };
    ctl_trk_tbl_valid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!trk_ctl_tbl_ack && waited <= TableAckCyclesMax);
    ctl_trk_tbl_valid <= 1'b0;
    rdata = trk_ctl_tbl_rsp.rdata[31:0];
    err   = trk_ctl_tbl_rsp.err;
    if (!trk_ctl_tbl_ack) begin
      fail($sformatf("no acknowledge for word %0d of line %0d", word, line));
      err = 1'b1;
    end
    @(posedge clk);
  endtask

  task automatic register_write(input int line, input int word, input int value);
    logic [31:0] rdata;
    bit err;
    int expected_err;
    expected_err = gmb_trk_write(line, word, value);
    table_access(line, word, 1'b1, value, rdata, err);
    check(err == bit'(expected_err), $sformatf(
          "write of %0h to word %0d of line %0d answered err=%0d, model %0d",
          value,
          word,
          line,
          err,
          expected_err
          ));
  endtask

  task automatic register_compare(input int line, input int word, input int expected,
                                  input logic [31:0] mask);
    logic [31:0] rdata;
    bit err;
    table_access(line, word, 1'b0, '0, rdata, err);
    check(!err && ((rdata & mask) == (expected & mask)), $sformatf(
          "line %0d word %0d reads %0h err=%0d, model %0h", line, word, rdata, err, expected));
  endtask

  task automatic register_read_refused(input int line, input int word);
    logic [31:0] rdata;
    bit err;
    int model_err;
    void'(gmb_trk_read(line, word, model_err));
    table_access(line, word, 1'b0, '0, rdata, err);
    check(model_err == 1 && err && rdata == 0, $sformatf(
          "line %0d read of unlisted word %0d: %0h err=%0d", line, word, rdata, err));
  endtask

  // Control drops a request while it is busy, and tells no one
  function automatic bit dropping(input int l);
    if (l != 0) return 1'b0;
    for (int i = 0; i < script_count; i++) begin
      if (script_action[i] == ScriptDrop && frame_symbols[l] >= script_symbol[i] &&
          frame_symbols[l] < script_symbol[i] + script_value[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Outputs of the tracker
  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (trk_ctl_slip[l] && trk_ctl_stuff[l]) fail($sformatf("line %0d slip and stuff", l));
        if (trk_ctl_slip[l] || trk_ctl_stuff[l]) begin
          if (frame_request[l] != 0) begin
            fail($sformatf("line %0d requested again while a request was pending", l));
          end
          if (dropping(l)) begin
            frame_dropped[l]++;
          end else begin
            frame_request[l] = trk_ctl_slip[l] ? 1 : -1;
          end
        end
        dut_events[l].slips += int'(trk_ctl_slip[l]);
        dut_events[l].stuffs += int'(trk_ctl_stuff[l]);
        dut_events[l].locks += int'(trk_ctl_lock[l]);
        dut_events[l].losses += int'(trk_ctl_lock_lost[l]);
        if (trk_ctl_vcxo_update[l]) begin
          int model_word;
          int unused_err;
          dut_events[l].updates++;
          model_word = gmb_trk_word(l);
          check(trk_ctl_vcxo_word[l] == VcxoWidth'(model_word), $sformatf(
                "line %0d VCXO word %0d, model %0d", l, $signed(trk_ctl_vcxo_word[l]), model_word));
          gmb_trk_line_word(l, int'($signed(trk_ctl_vcxo_word[l])));
          foreach (CheckedWords[i])
          expected_words[l][i] = gmb_trk_read(l, CheckedWords[i], unused_err);
          read_lines.push_back(l);
        end
      end
    end
  end

  // Register reads after every update, and scripted writes
  initial begin
    forever begin
      wait ((read_lines.size() > 0 || script_writes.size() > 0) && !access_busy);
      access_busy = 1'b1;
      while (script_writes.size() > 0) begin
        script_write_t step;
        step = script_writes.pop_front();
        register_write(0, step.word, step.value);
      end
      while (read_lines.size() > 0) begin
        int l;
        l = read_lines.pop_front();
        foreach (CheckedWords[i]) begin
          register_compare(
              l, CheckedWords[i], expected_words[l][i],
              (CheckedWords[i] == RegStatus && free_running) ? ~StatusPendingBits : '1);
        end
      end
      access_busy = 1'b0;
    end
  end

  // Compare what the tracker did for the finished symbols with the model
  function automatic void compare_events(input int l);
    string where;
    where = $sformatf("line %0d symbol %0d", l, frame_symbols[l]);
    check(dut_events[l].updates == model_events[l].updates, $sformatf(
          "%s: %0d updates, model %0d", where, dut_events[l].updates, model_events[l].updates));
    check(dut_events[l].slips == model_events[l].slips, $sformatf(
          "%s: %0d slip requests, model %0d", where, dut_events[l].slips, model_events[l].slips));
    check(dut_events[l].stuffs == model_events[l].stuffs, $sformatf(
          "%s: %0d stuff requests, model %0d", where, dut_events[l].stuffs, model_events[l].stuffs
          ));
    check(dut_events[l].locks == model_events[l].locks, $sformatf(
          "%s: %0d locks, model %0d", where, dut_events[l].locks, model_events[l].locks));
    check(dut_events[l].losses == model_events[l].losses, $sformatf(
          "%s: %0d lock losses, model %0d", where, dut_events[l].losses, model_events[l].losses));
  endfunction

  // The loop must be in the scripted gear when the event reaches it
  function automatic void script_gear_check(input int i);
    if (script_gear[i] == AnyGear) return;
    check(gmb_trk_gear(0) == script_gear[i], $sformatf(
          "%s at symbol %0d found the loop in gear %0d, scripted for %0d",
          script_action[i].name(),
          script_symbol[i],
          gmb_trk_gear(
              0
          ),
          script_gear[i]
          ));
  endfunction

  // Framer timing stage: tag of the next sample of line l
  function automatic gmb_sample_tag_t next_tag(input int l, output int flags);
    gmb_sample_tag_t tag;
    int size;
    size = 1 << frame_log2n[l];
    if (frame_pos[l] == 0) begin
      frame_flags[l]   = 0;
      frame_discard[l] = frame_ce[l];
      for (int i = 0; i < script_count; i++) begin
        if (l == 0 && script_symbol[i] == frame_symbols[l]) begin
          case (script_action[i])
            ScriptBank: frame_flags[l] |= TagEvBank;
            ScriptFrame: frame_flags[l] |= TagEvFrame;
            ScriptOffset: begin
              frame_flags[l] |= TagEvOffset;
              frame_discard[l] += script_value[i];
            end
            default: continue;
          endcase
          script_gear_check(i);
        end
      end
      if (frame_request[l] > 0) begin
        frame_discard[l]++;
        frame_flags[l] = TagEvSlip;
        frame_moves[l]++;
      end else if (frame_request[l] < 0) begin
        if (frame_discard[l] > 0) begin
          frame_discard[l]--;
          frame_flags[l] = TagEvStuff;
          frame_moves[l]--;
        end else begin
          frame_flags[l] = TagEvStuff | TagEvStuffRefused;
          frame_refused[l]++;
        end
      end
      frame_request[l] = 0;
    end
    flags = frame_flags[l];
    if (frame_pos[l] == 0) flags |= TagPeriodStart;
    if (frame_pos[l] >= frame_discard[l]) flags |= TagKeep;
    if (frame_pos[l] == frame_discard[l]) flags |= TagFirstKept;
    if (frame_pos[l] == frame_discard[l] + size - 1) flags |= TagLastKept;
    tag = '0;
    tag.line = LineWidth'(l);
    tag.log2n = Log2nWidth'(frame_log2n[l]);
    tag.pos = PosWidth'(frame_pos[l]);
    tag.period_start = (flags & TagPeriodStart) != 0;
    tag.keep = (flags & TagKeep) != 0;
    tag.first_kept = (flags & TagFirstKept) != 0;
    tag.last_kept = (flags & TagLastKept) != 0;
    tag.ev_slip = (flags & TagEvSlip) != 0;
    tag.ev_stuff = (flags & TagEvStuff) != 0;
    tag.ev_stuff_refused = (flags & TagEvStuffRefused) != 0;
    tag.ev_offset = (flags & TagEvOffset) != 0;
    tag.ev_bank = (flags & TagEvBank) != 0;
    tag.ev_frame = (flags & TagEvFrame) != 0;
    tag.seq = SeqWidth'(frame_seq[l]);
    return tag;
  endfunction

  function automatic void advance(input int l);
    frame_pos[l]++;
    if (frame_pos[l] == frame_discard[l] + (1 << frame_log2n[l])) begin
      frame_pos[l] = 0;
      frame_seq[l] = (frame_seq[l] + 1) % (1 << SeqWidth);
    end
  endfunction

  // One sample of line l: tag, value, model, checks at the symbol end
  function automatic gmb_sample_tag_t drive_sample(input int l,
                                                   output logic [TeqOutWidth-1:0] value);
    gmb_sample_tag_t tag;
    int flags;
    int sample;
    int out;
    tag = next_tag(l, flags);
    sample = gmb_trk_line_next(l);
    value = TeqOutWidth'(sample);

    // The previous update finished long ago, so its outputs must all be out
    if ((flags & TagLastKept) != 0) begin
      compare_events(l);
      check(trk_ctl_slope[l] == 32'(gmb_trk_slope(l)), $sformatf(
            "line %0d symbol %0d slope %0d, model %0d",
            l,
            frame_symbols[l],
            $signed(
                trk_ctl_slope[l]
            ),
            gmb_trk_slope(
                l
            )
            ));
    end

    if ((flags & TagFirstKept) != 0) frame_first_time[l] = gmb_trk_line_time(l);

    // Register writes halfway through the symbol, far from either end
    if (l == 0 && frame_pos[l] == frame_discard[l] + (1 << (frame_log2n[l] - 1))) begin
      for (int i = 0; i < script_count; i++) begin
        if (script_symbol[i] == frame_symbols[l]) begin
          case (script_action[i])
            ScriptPilot: script_writes.push_back('{word: RegPilot1, value: script_value[i]});
            ScriptLossThresh:
            script_writes.push_back('{word: RegLossThresh, value: script_value[i]});
            default: continue;
          endcase
          script_gear_check(i);
        end
      end
    end

    out = gmb_trk_sample(l, frame_log2n[l], frame_pos[l], flags, frame_seq[l], 0, 0, sample);
    model_events[l].updates += int'((out & OutUpdate) != 0);
    model_events[l].slips += int'((out & OutSlip) != 0);
    model_events[l].stuffs += int'((out & OutStuff) != 0);
    model_events[l].locks += int'((out & OutLock) != 0);
    model_events[l].losses += int'((out & OutLockLost) != 0);

    if ((flags & TagLastKept) != 0) begin
      gmb_trk_meter_symbol(l, frame_first_time[l], gmb_trk_line_time(l), frame_moves[l]);
      frame_symbols[l]++;
    end
    advance(l);
    return tag;
  endfunction

  // Beats every 11 cycles until every line has finished the given symbols
  task automatic stream(input int symbols);
    bit finished;
    int turn;
    turn = 0;
    do begin
      gmb_teq_beat_t beat;
      logic [TeqOutWidth-1:0] value;
      @(posedge clk);
      if (turn < NUM_LINES) begin
        int l;
        l = turn;
        beat = '0;
        for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
          beat.tag[s] = drive_sample(l, value);
          beat.sample[s] = value;
        end
        teq_buf_valid <= 1'b1;
        teq_buf_beat  <= beat;
      end else begin
        teq_buf_valid <= 1'b0;
      end
      turn = (turn + 1) % BeatCycles;
      finished = 1'b1;
      for (int l = 0; l < NUM_LINES; l++) if (frame_symbols[l] < symbols) finished = 1'b0;
    end while (!finished);
    @(posedge clk);
    teq_buf_valid <= 1'b0;
    repeat (StrobeTimeout) @(posedge clk);
    wait (read_lines.size() == 0 && !access_busy);
    for (int l = 0; l < NUM_LINES; l++) compare_events(l);
  endtask

  // Case set-up: reset, line models, registers, coefficient jobs
  typedef struct {
    string name;
    int    log2n;
    int    ce;
    real   snr_db;
    int    pilot_k[PilotsMax];
    real   amplitude[PilotsMax];
    bit    gains;
    int    vcxo_start;
    int    acq_len;
    int    wide_len;
    int    capture_log2;
    int    lock;
    real   offset_ppm[LinesMax];
    int    symbols;
    bit    free_running;
    bit    measure_lock;
    int    min_slips;
    int    min_stuffs;
    int    min_refused;
    int    min_dropped;
    int    min_losses;
    int    script_count;
    int    script_symbol[ScriptMax];
    script_e script_action[ScriptMax];
    int    script_value[ScriptMax];
    int    script_gear[ScriptMax];
  } case_t;

  function automatic void add_script(inout case_t test, input int symbol, input script_e action,
                                     input int value, input int gear);
    test.script_symbol[test.script_count] = symbol;
    test.script_action[test.script_count] = action;
    test.script_value[test.script_count]  = value;
    test.script_gear[test.script_count]   = gear;
    test.script_count++;
  endfunction

  // Unlisted words answer with an error and read as 0
  localparam int UnlistedWords[6] = '{14, 15, 26, 31, 52, 63};

  task automatic run_case(input case_t test);
    logic [31:0] unused_data;
    bit unused_err;
    if (case_filter != "" && case_filter != test.name) return;
    case_name = test.name;
    case_errors = 0;
    free_running = test.free_running;
    script_count = test.script_count;
    script_symbol = test.script_symbol;
    script_action = test.script_action;
    script_value = test.script_value;
    script_gear = test.script_gear;
    rst_n <= 1'b0;
    teq_buf_valid <= 1'b0;
    ctl_trk_tbl_valid <= 1'b0;
    ctl_line_cfg <= '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      gmb_frm_status_t status;
      status = '0;
      status.log2n = Log2nWidth'(test.log2n);
      tim_ctl_status[l] <= status;
    end
    gmb_trk_init(NUM_LINES);
    for (int l = 0; l < NUM_LINES; l++) begin
      frame_log2n[l] = test.log2n;
      frame_ce[l] = test.ce;
      frame_pos[l] = 0;
      frame_seq[l] = 0;
      frame_request[l] = 0;
      frame_symbols[l] = 0;
      frame_moves[l] = 0;
      frame_refused[l] = 0;
      frame_dropped[l] = 0;
      dut_events[l] = '{default: 0};
      model_events[l] = '{default: 0};
      gmb_trk_meter_reset(l);
      gmb_trk_frame(l, test.log2n);
      gmb_trk_line_config(l, test.log2n, test.ce, test.offset_ppm[l], test.snr_db, 17 * l + 3);
      for (int p = 0; p < PilotsMax; p++) begin
        gmb_trk_line_pilot(l, p, test.pilot_k[p], test.amplitude[p], 0.4 + 1.3 * p + 0.7 * l);
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    access_busy = 1'b1;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (test.gains) begin
        gmb_trk_gains(l, test.log2n, test.ce);
        for (int word = RegKa; word <= RegKiNarrow; word++) begin
          int value;
          int unused;
          value = gmb_trk_read(l, word, unused);
          register_write(l, word, value);
        end
      end else begin
        for (int word = RegKa; word <= RegKiNarrow; word++) register_write(l, word, 0);
      end
      register_write(l, RegGear, test.acq_len | test.wide_len << 8);
      register_write(l, RegCapture, test.capture_log2);
      register_write(l, RegLock, test.lock);
      register_write(l, RegVcxoStart, test.vcxo_start);
      register_write(l, RegMix, 257);
      register_write(l, RegMix, 0);
      register_write(l, RegLock, 0);
      register_write(l, RegCapture, CaptureLog2Max + 1);
      register_write(l, RegTiming, 5);
      register_write(l, UnlistedWords[l%$size(UnlistedWords)], 1);
      foreach (UnlistedWords[i]) register_read_refused(l, UnlistedWords[i]);
      for (int p = 0; p < PilotsMax; p++) begin
        register_write(l, RegPilot0 + p,
                       test.pilot_k[p] | (test.amplitude[p] > 0.0 ? 32'h10000 : 0));
      end
    end
    repeat (JobCycles * NUM_LINES) @(posedge clk);

    // Coefficients, reciprocals and the registers as written
    for (int l = 0; l < NUM_LINES; l++) begin
      int unused;
      for (int word = RegPilot0; word <= RegCapture; word++) begin
        register_compare(l, word, gmb_trk_read(l, word, unused), '1);
      end
      register_compare(l, RegStatus, gmb_trk_read(l, RegStatus, unused), '1);
      for (int p = 0; p < PilotsMax; p++) begin
        if (test.amplitude[p] > 0.0) begin
          for (int word = 0; word < 4; word++) begin
            register_compare(l, RegCos0 + 4 * p + word, gmb_trk_read(
                             l, RegCos0 + 4 * p + word, unused), '1);
          end
          for (int word = 0; word < 2; word++) begin
            register_compare(l, RegRecip0 + 2 * p + word, gmb_trk_read(
                             l, RegRecip0 + 2 * p + word, unused), '1);
          end
        end
      end
    end
    access_busy = 1'b0;

    // Start the loops and the framers together
    // The whole vector is written at once, because Verilator keeps only the
    // last of several indexed nonblocking writes made in one loop.
    begin
      gmb_line_cfg_t [NUM_LINES-1:0] start_cfg;
      start_cfg = '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        start_cfg[l].enable = 1'b1;
        start_cfg[l].track = 1'b1;
        start_cfg[l].log2n = Log2nWidth'(test.log2n);
        start_cfg[l].ce = CeWidth'(test.ce);
        gmb_trk_config(l, 1, 1);
      end
      ctl_line_cfg <= start_cfg;
    end
    repeat (8) @(posedge clk);
    stream(test.symbols);

    for (int l = 0; l < NUM_LINES; l++) begin
      int  lock_symbols;
      int  count;
      int  lost;
      real rms_error;
      real mean_error;
      gmb_trk_meter_result(l, lock_symbols, count, rms_error, mean_error, lost);
      $display(
          "trk %s line %0d: %0d symbols, %0d updates, %0d slips, %0d stuffs, %0d refused, %0d dropped, %0d locks, %0d losses, lock at %0d",
          test.name, l, frame_symbols[l], dut_events[l].updates, dut_events[l].slips,
          dut_events[l].stuffs, frame_refused[l], frame_dropped[l], dut_events[l].locks,
          dut_events[l].losses, lock_symbols);
      if (test.measure_lock) begin
        $display("GMB-TRK lock_symbols=%0d rms_error=%.4f mean_error=%.4f over %0d symbols",
                 lock_symbols, rms_error, mean_error, count);
        check(lock_symbols >= 0 && lock_symbols <= LockTarget, $sformatf(
              "line %0d locked at symbol %0d", l, lock_symbols));
        check(count > 0 && rms_error < PhaseTarget && lost == 0, $sformatf(
              "line %0d rms error %.4f over %0d symbols after lock, %0d losses",
              l,
              rms_error,
              count,
              lost
              ));
      end
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      check(
          model_events[l].slips >= test.min_slips && model_events[l].stuffs >= test.min_stuffs
            && frame_refused[l] >= test.min_refused && model_events[l].losses >= test.min_losses
            && frame_dropped[l] >= test.min_dropped,
          $sformatf(
          "line %0d: model asked for %0d slips and %0d stuffs, %0d refused, %0d dropped, %0d lock losses",
          l,
          model_events[l].slips,
          model_events[l].stuffs,
          frame_refused[l],
          frame_dropped[l],
          model_events[l].losses
          ));
    end
    check(gmb_trk_errors() == 0, "model reported errors");
    ctl_line_cfg <= '0;
    for (int l = 0; l < NUM_LINES; l++) gmb_trk_config(l, 0, 0);
    repeat (8) @(posedge clk);
  endtask

  // Cases of the build
  function automatic case_t base_case(input string name, input int log2n, input int ce);
    case_t test;
    test.name = name;
    test.log2n = log2n;
    test.ce = ce;
    test.snr_db = 30.0;
    test.pilot_k[0] = (1 << log2n) / 8;
    test.pilot_k[1] = (1 << log2n) / 4;
    test.amplitude[0] = PilotAmplitude;
    test.amplitude[1] = PilotAmplitude;
    test.gains = 1'b1;
    test.vcxo_start = 0;
    test.acq_len = int'(AcqLenReset);
    test.wide_len = int'(WideLenReset);
    test.capture_log2 = int'(CaptureLog2Reset);
    test.lock = int'(LockCountReset) | int'(LossCountReset) << 8;
    test.offset_ppm = '{default: 0.0};
    test.symbols = lock_run_symbols;
    test.free_running = 1'b1;
    test.measure_lock = 1'b0;
    test.min_slips = 0;
    test.min_stuffs = 0;
    test.min_refused = 0;
    test.min_dropped = 0;
    test.min_losses = 0;
    test.script_count = 0;
    return test;
  endfunction

  initial begin
    case_t test;
    done = 1'b0;
    error_count = 0;
    check_count = 0;
    rst_n = 1'b0;
    access_busy = 1'b1;
    monitor_on = 1'b0;
    teq_buf_valid = 1'b0;
    ctl_trk_tbl_valid = 1'b0;
    if (!$value$plusargs("LOCK_SYMBOLS=%d", lock_run_symbols)) lock_run_symbols = LOCK_SYMBOLS;
    if (!$value$plusargs("TRK_CASE=%s", case_filter)) case_filter = "";
    if (!$value$plusargs("TRK_ERRORS=%d", errors_shown)) errors_shown = ErrorsShown;
    wait (start);
    monitor_on = 1'b1;

    if (NUM_LINES == 1) begin
      // Loop from start at +-100 ppm, N = 16,384
      test = base_case("cpe_plus_100ppm", LOG2N_MAX, CeMax);
      test.offset_ppm[0] = 100.0;
      test.measure_lock = 1'b1;
      run_case(test);
      test = base_case("cpe_minus_100ppm", LOG2N_MAX, CeMax);
      test.offset_ppm[0] = -100.0;
      test.measure_lock = 1'b1;
      run_case(test);

      // Slips and stuffs with the loop gains at zero, so that the framer
      // alone follows the drift (0.35 sample per symbol). At CE = 0 the first
      // refused stuff holds off the rest. With CE, the framer drops the
      // requests of symbols 8 to 13, and the tracker must ask again once each
      // has expired.
      for (int ce_index = 0; ce_index < 2; ce_index++) begin
        for (int sign = -1; sign <= 1; sign += 2) begin
          int ce;
          ce = ce_index == 0 ? 0 : CeMax;
          test = base_case($sformatf("%s_ce%0d", sign > 0 ? "slips" : "stuffs", ce), 11, ce);
          test.gains = 1'b0;
          test.acq_len = 0;
          test.wide_len = 0;
          test.capture_log2 = 0;
          test.offset_ppm[0] = sign * 0.35e6 / ((1 << 11) + ce);
          test.symbols = 24;
          test.min_slips = sign > 0 ? 4 : 0;
          test.min_stuffs = sign < 0 ? (ce == 0 ? 1 : 4) : 0;
          test.min_refused = (sign < 0 && ce == 0) ? 1 : 0;
          if (ce != 0) begin
            add_script(test, 8, ScriptDrop, 6, AnyGear);
            test.min_dropped = 2;
          end
          run_case(test);
        end
      end

      // Highest tone at full scale, no noise, pilot 0 off
      test = base_case("highest_tone", LOG2N_MAX, 0);
      test.pilot_k[0] = 0;
      test.amplitude[0] = 0.0;
      test.pilot_k[1] = (1 << (LOG2N_MAX - 1)) - 1;
      test.amplitude[1] = FullScale;
      test.snr_db = NoNoise;
      test.symbols = 3;
      run_case(test);

      // Bank switches in acquisition and capture, an offset, a lost lock, a
      // pilot write and a frame change, at N = 512 with short gears
      test = base_case("events", Log2nMin, 32);
      test.offset_ppm[0] = 100.0;
      test.acq_len = 4;
      test.wide_len = 6;
      test.capture_log2 = 2;
      test.lock = 4 | 2 << 8;
      test.symbols = 72;
      test.min_losses = 1;
      add_script(test, 2, ScriptBank, 0, int'(GearAcquire));
      add_script(test, 6, ScriptBank, 0, int'(GearCapture));
      add_script(test, 24, ScriptOffset, 3, int'(GearNarrow));
      add_script(test, 28, ScriptLossThresh, 0, int'(GearNarrow));
      add_script(test, 36, ScriptLossThresh, int'(LossThreshReset), int'(GearWide));
      add_script(test, 46, ScriptPilot, test.pilot_k[1] | 32'h10000, int'(GearNarrow));
      add_script(test, 50, ScriptFrame, 0, int'(GearAcquire));
      run_case(test);
    end else begin
      // Four lines at different offsets, short gears so that every gear runs
      test = base_case("line_card", LOG2N_MAX, 640);
      test.offset_ppm = '{100.0, -60.0, 25.0, -100.0};
      test.acq_len = 2;
      test.wide_len = 3;
      test.capture_log2 = 1;
      test.lock = 2 | 2 << 8;
      test.symbols = 12;
      run_case(test);
    end
    done = 1'b1;
  end

endmodule
