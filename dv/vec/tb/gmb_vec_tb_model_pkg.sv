// Reference model, binder channel and double-precision path of the vectoring block, imported from C

package gmb_vec_tb_model_pkg;

  timeunit 1ps; timeprecision 1ps;
  import gmb_vec_tb_util_pkg::*;
  import gmb_vec_tb_agents_pkg::*;

  localparam int ModelTones = 4096;

  // Symbol verdicts
  localparam int SymPass = 0;
  localparam int SymMember = 1;
  localparam int SymLate = 2;
  localparam int SymSize = 3;
  localparam int SymFlushed = 4;

  // Report sample verdicts
  localparam int ErrApplied = 0;
  localparam int ErrDropAge = 1;
  localparam int ErrDropAdapt = 2;
  localparam int ErrDropIncomplete = 3;
  localparam int ErrDropBand = 4;

  // Observed events
  localparam int EventUpdateDone = 0;
  localparam int EventClearDone = 1;
  localparam int EventFlushDone = 2;
  localparam int EventSettled = 3;

  // Output starts
  localparam int OutNone = 0;
  localparam int OutOk = 1;
  localparam int OutEarly = 2;

  // Residual kinds
  localparam int ResidualModel = 0;
  localparam int ResidualNone = 1;
  localparam int ResidualDouble = 2;
  localparam int ResidualFirstOrder = 3;
  localparam int ResidualFull = 4;

  // Block model
  import "DPI-C" function void gmb_vec_m_reset(input longint cycle);
  import "DPI-C" function int gmb_vec_m_apb(
    input  longint setup_cycle,
    input  longint access_cycle,
    input  int     write,
    input  int     addr,
    input  int     wdata,
    input  int     strb,
    input  int     prdata_seen,
    input  int     pslverr_seen,
    output int     prdata_expected,
    output int     pslverr_expected
  );
  import "DPI-C" function int gmb_vec_m_in_symbol(
    input int     dir,
    input longint first_cycle,
    input longint last_cycle,
    input int     line,
    input int     tuser,
    input int     tones,
    input int     re         [ModelTones],
    input int     im         [ModelTones]
  );
  import "DPI-C" function int gmb_vec_m_in_stall(
    input int     dir,
    input longint cycle,
    input int     line,
    input int     tuser,
    input longint first_cycle,
    input int     tones_taken,
    input int     out_sent,
    input longint out_last_shown
  );
  import "DPI-C" function void gmb_vec_m_in_stall_end(
    input int     dir,
    input longint cycle
  );
  import "DPI-C" function int gmb_vec_m_out_begin(
    input  int     dir,
    input  longint cycle,
    output int     line,
    output int     tuser,
    output int     tones
  );
  import "DPI-C" function int gmb_vec_m_out_end(
    input  int     dir,
    input  longint first_cycle,
    input  longint last_cycle,
    input  longint last_shown,
    input  int     sent       [ModelTones],
    input  int     re_seen    [ModelTones],
    input  int     im_seen    [ModelTones],
    output int     re_expected[ModelTones],
    output int     im_expected[ModelTones]
  );
  import "DPI-C" function int gmb_vec_m_err_sample(
    input longint cycle,
    input int     line,
    input int     tuser,
    input int     data,
    input int     last
  );
  import "DPI-C" function int gmb_vec_m_event(
    input int     kind,
    input int     dir,
    input longint cycle
  );
  import "DPI-C" function int gmb_vec_m_irq(input longint cycle);
  import "DPI-C" function int gmb_vec_m_coef(
    input int dir,
    input int tone,
    input int row_line,
    input int column_line
  );
  import "DPI-C" function int gmb_vec_m_diag(
    input  int line,
    input  int tone,
    output int d_re,
    output int d_im,
    output int r_re,
    output int r_im,
    output int r_exp
  );
  import "DPI-C" function void gmb_vec_m_sync_ref(
    input  int dir,
    output int index,
    output int phase,
    output int count
  );
  import "DPI-C" function int gmb_vec_m_counter(input int addr);
  import "DPI-C" function int gmb_vec_m_pending(input int dir);
  import "DPI-C" function int gmb_vec_m_sync_sets(
    input  int dir,
    output int last_count,
    output int last_complete
  );
  import "DPI-C" function int gmb_vec_m_updates();
  import "DPI-C" function int gmb_vec_m_checks();
  import "DPI-C" function int gmb_vec_recip(
    input  int d_re,
    input  int d_im,
    output int r_re,
    output int r_im,
    output int r_exp
  );

  // Double-precision path
  import "DPI-C" function void gmb_vec_d_coef(
    input  int  dir,
    input  int  tone,
    input  int  row_line,
    input  int  column_line,
    output real re,
    output real im
  );
  import "DPI-C" function void gmb_vec_d_diag(
    input  int  line,
    input  int  tone,
    output real d_re,
    output real d_im
  );

  // Binder
  import "DPI-C" function void gmb_vec_ch_config(
    input int  log2n,
    input int  seed,
    input real noise_db,
    input real fext_db
  );
  import "DPI-C" function void gmb_vec_ch_sync_config(
    input int dir,
    input int pilot_log2,
    input int us_scale_log2,
    input int ds_scale_log2
  );
  import "DPI-C" function int gmb_vec_ch_pattern(
    input int dir,
    input int tone
  );
  import "DPI-C" function int gmb_vec_ch_pilot_word(
    input int dir,
    input int line,
    input int word
  );
  import "DPI-C" function void gmb_vec_ch_gain(
    input  int  dir,
    input  int  tone,
    input  int  row_line,
    input  int  column_line,
    output real re,
    output real im
  );
  import "DPI-C" function void gmb_vec_ch_us_symbol(
    input int line,
    input int seq,
    input int count,
    output int re[ModelTones],
    output int im[ModelTones]
  );
  import "DPI-C" function void gmb_vec_ch_ds_symbol(
    input int line,
    input int seq,
    input int count,
    output int re[ModelTones],
    output int im[ModelTones]
  );
  import "DPI-C" function void gmb_vec_ch_ds_output(
    input int line,
    input int seq,
    input int re  [ModelTones],
    input int im  [ModelTones]
  );
  import "DPI-C" function int gmb_vec_ch_ds_receive(
    input int mask,
    input int seq,
    input int count
  );
  import "DPI-C" function void gmb_vec_ch_ds_report(
    input  int line,
    input  int tone,
    input  int count,
    output int data,
    output int tuser
  );
  import "DPI-C" function real gmb_vec_ch_residual(
    input int dir,
    input int line,
    input int lo,
    input int hi,
    input int mask,
    input int kind
  );
  import "DPI-C" function void gmb_vec_ch_converge(
    input int dir,
    input int syncs,
    input int step
  );

  function automatic void split(int dir, longint unsigned data, output int re, output int im);
    if (dir == DirUs) begin
      re = int'(data[31:0]);
      im = int'(data[63:32]);
    end else begin
      re = sext(data[15:0], 16);
      im = sext(data[31:16], 16);
    end
  endfunction

  function automatic longint unsigned join_parts(int dir, int re, int im);
    if (dir == DirUs) return {32'(im), 32'(re)};
    return 64'({16'(im), 16'(re)});
  endfunction

  // Thin layer between the scoreboard and the model's calls
  class gmb_vec_ref;
    bit     debug;
    int     begun_line    [2];
    int     begun_user    [2];
    int     begun_tones   [2];
    bit     begun         [2];
    longint out_early     [2];
    longint symbols_member[2];
    longint verdicts      [2] [5];
    longint taken         [2];
    longint begun_count   [2];
    longint err_verdicts  [5];

    function new();
      debug = $test$plusargs("VEC_DEBUG");
      for (int dir = 0; dir < 2; dir++) begin
        begun[dir] = 0;
        taken[dir] = 0;
        begun_count[dir] = 0;
        out_early[dir] = 0;
        symbols_member[dir] = 0;
        for (int kind = 0; kind < 5; kind++) verdicts[dir][kind] = 0;
      end
      for (int kind = 0; kind < 5; kind++) err_verdicts[kind] = 0;
    endfunction

    function void reset(longint cycle);
      gmb_vec_m_reset(cycle);
      for (int dir = 0; dir < 2; dir++) begin
        begun[dir] = 0;
        taken[dir] = 0;
        begun_count[dir] = 0;
      end
    endfunction

    function void apb(bit write, int addr, int wdata, int strb, int rdata, bit slverr,
                      longint setup_cycle, longint done_cycle);
      int expected_rdata;
      int expected_slverr;
      int verdict;
      verdict = gmb_vec_m_apb(
          setup_cycle,
          done_cycle,
          write,
          addr,
          wdata,
          strb,
          rdata,
          slverr,
          expected_rdata,
          expected_slverr
      );
      if (debug && (write || verdict != 0))
        $display(
            "GMB-DEBUG apb %s 0x%04x data 0x%08x cycles %0d..%0d pslverr %0b",
            write ? "write" : "read",
            addr,
            write ? wdata : rdata,
            setup_cycle,
            done_cycle,
            slverr
        );
      gmb_vec_log::checks++;
      if (verdict & 1)
        gmb_vec_log::error($sformatf(
                           "APB %s 0x%04x: PSLVERR %0b, model %0b",
                           write ? "write" : "read",
                           addr,
                           slverr,
                           expected_slverr
                           ));
      if (verdict & 2)
        gmb_vec_log::error($sformatf(
                           "APB read 0x%04x: 0x%08x, model 0x%08x", addr, rdata, expected_rdata));
    endfunction

    function int input_symbol(int dir, gmb_vec_symbol symbol);
      int re[ModelTones];
      int im[ModelTones];
      int verdict;
      for (int tone = 0; tone < ModelTones; tone++) begin
        re[tone] = 0;
        im[tone] = 0;
      end
      for (int tone = 0; tone < symbol.tones() && tone < ModelTones; tone++)
      split(dir, symbol.data[tone], re[tone], im[tone]);
      verdict = gmb_vec_m_in_symbol(
          dir,
          symbol.first_cycle,
          symbol.last_cycle,
          symbol.line,
          symbol.user,
          symbol.tones(),
          re,
          im
      );
      if (verdict >= 0 && verdict < 5) verdicts[dir][verdict]++;
      if (verdict != SymFlushed) taken[dir]++;
      if (debug)
        $display(
            "GMB-DEBUG %s in line %0d tag 0x%0x tones %0d cycles %0d..%0d verdict %0d",
            dir_name(
                dir
            ),
            symbol.line,
            symbol.user,
            symbol.tones(),
            symbol.first_cycle,
            symbol.last_cycle,
            verdict
        );
      case (verdict)
        SymMember: gmb_vec_cover::hit($sformatf("%s_member", dir_name(dir)));
        SymLate: gmb_vec_cover::hit($sformatf("%s_late", dir_name(dir)));
        SymSize: gmb_vec_cover::hit($sformatf("%s_size", dir_name(dir)));
        SymFlushed: gmb_vec_cover::hit($sformatf("%s_flushed", dir_name(dir)));
        default: gmb_vec_cover::hit($sformatf("%s_pass", dir_name(dir)));
      endcase
      return verdict;
    endfunction

    function void input_stall(int dir, longint cycle, int line, int user, longint first_cycle,
                              int tones_taken, int out_sent, longint out_last_shown);
      int verdict;
      verdict = gmb_vec_m_in_stall(dir, cycle, line, user, first_cycle, tones_taken, out_sent,
                                   out_last_shown);
      if (debug && (verdict != 0 || tones_taken == 0))
        $display(
            "GMB-DEBUG %s stall cycle %0d line %0d tag 0x%0x taken %0d verdict %0d",
            dir_name(
                dir
            ),
            cycle,
            line,
            user,
            tones_taken,
            verdict
        );
      if (verdict == 1) gmb_vec_cover::hit($sformatf("%s_stall_closure", dir_name(dir)));
    endfunction

    function void input_stall_end(int dir, longint cycle);
      gmb_vec_m_in_stall_end(dir, cycle);
    endfunction

    function void err_sample(gmb_vec_beat_t beat, longint cycle);
      int verdict;
      verdict = gmb_vec_m_err_sample(cycle, beat.id, beat.user, int'(beat.data), beat.last);
      if (verdict >= 0 && verdict < 5) err_verdicts[verdict]++;
      gmb_vec_cover::hit($sformatf("err_verdict_%0d", verdict));
    endfunction

    function void output_start(int dir, int line, int user, longint cycle);
      int result;
      result = gmb_vec_m_out_begin(dir, cycle, begun_line[dir], begun_user[dir], begun_tones[dir]);
      if (debug)
        $display(
            "GMB-DEBUG %s out line %0d tag 0x%0x cycle %0d result %0d",
            dir_name(
                dir
            ),
            line,
            user,
            cycle,
            result
        );
      begun[dir] = result != OutNone;
      begun_count[dir]++;
      if (result == OutEarly) begin
        out_early[dir]++;
        gmb_vec_log::error($sformatf(
                           "%s output symbol line %0d tag 0x%0x left while its set was open",
                           dir_name(
                               dir
                           ),
                           line,
                           user
                           ));
      end
      if (result == OutNone)
        gmb_vec_log::error(
            $sformatf(
            "%s output symbol line %0d tag 0x%0x: the model expects none", dir_name(dir), line, user
            ));
      else begin
        gmb_vec_log::check(line == begun_line[dir] && user == begun_user[dir], $sformatf(
                           "%s output symbol line %0d tag 0x%0x, the model expects line %0d tag 0x%0x",
                           dir_name(
                               dir
                           ),
                           line,
                           user,
                           begun_line[dir],
                           begun_user[dir]
                           ));
      end
    endfunction

    // Returns the tones that match no allowed value
    function int output_end(int dir, gmb_vec_symbol symbol, output int first_bad,
                            output longint unsigned seen, output longint unsigned expected);
      int re_seen[ModelTones];
      int im_seen[ModelTones];
      int re_expected[ModelTones];
      int im_expected[ModelTones];
      int sent[ModelTones];
      int bad;
      first_bad = -1;
      seen = 0;
      expected = 0;
      if (!begun[dir]) return 0;
      begun[dir] = 0;
      gmb_vec_log::check(symbol.tones() == begun_tones[dir], $sformatf(
                         "%s output symbol line %0d tag 0x%0x has %0d tones, the model expects %0d",
                         dir_name(
                             dir
                         ),
                         symbol.line,
                         symbol.user,
                         symbol.tones(),
                         begun_tones[dir]
                         ));
      for (int tone = 0; tone < ModelTones; tone++) begin
        re_seen[tone] = 0;
        im_seen[tone] = 0;
        sent[tone] = 0;
      end
      for (int tone = 0; tone < symbol.tones() && tone < ModelTones; tone++) begin
        split(dir, symbol.data[tone], re_seen[tone], im_seen[tone]);
        sent[tone] = int'(symbol.sent[tone] - symbol.first_cycle);
      end
      bad = gmb_vec_m_out_end(
          dir,
          symbol.first_cycle,
          symbol.last_cycle,
          symbol.last_shown,
          sent,
          re_seen,
          im_seen,
          re_expected,
          im_expected
      );
      if (bad > 0) begin
        for (int tone = 0; tone < symbol.tones() && tone < ModelTones; tone++)
        if (re_seen[tone] != re_expected[tone] || im_seen[tone] != im_expected[tone]) begin
          first_bad = tone;
          seen = symbol.data[tone];
          expected = join_parts(dir, re_expected[tone], im_expected[tone]);
          break;
        end
      end
      return bad;
    endfunction

    function int event_seen(int kind, int dir, longint cycle);
      return gmb_vec_m_event(kind, dir, cycle);
    endfunction

    function int irq(longint cycle);
      return gmb_vec_m_irq(cycle);
    endfunction

    // Symbols taken whole that have not started to leave; flushes are not subtracted
    function longint pending_outputs(int dir);
      return taken[dir] - begun_count[dir];
    endfunction

    function void final_check();
      $display("GMB-TB model checks %0d, updates %0d", gmb_vec_m_checks(), gmb_vec_m_updates());
      if (gmb_vec_m_checks() > 0)
        gmb_vec_log::error($sformatf(
                           "the model reported %0d faults (VEC MODEL lines)", gmb_vec_m_checks()));
      for (int dir = 0; dir < 2; dir++)
      $display(
          "GMB-TB %s verdicts: pass %0d member %0d late %0d size %0d flushed %0d, early starts %0d",
          dir_name(
              dir
          ),
          verdicts[dir][0],
          verdicts[dir][1],
          verdicts[dir][2],
          verdicts[dir][3],
          verdicts[dir][4],
          out_early[dir]
      );
      $display("GMB-TB report samples: applied %0d age %0d adapt %0d incomplete %0d band %0d",
               err_verdicts[0], err_verdicts[1], err_verdicts[2], err_verdicts[3], err_verdicts[4]);
    endfunction
  endclass

endpackage
