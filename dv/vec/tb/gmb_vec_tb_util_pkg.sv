// Testbench basics of the vectoring block: random source, log, cover points, register map

package gmb_vec_tb_util_pkg;

  timeunit 1ps; timeprecision 1ps;

  // Seeded generator for bulk stimulus (xorshift64*)
  class gmb_vec_rng;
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

    // Signed value of the given width, biased toward small magnitudes
    function int part(int width);
      int bits;
      bits = range(1, width);
      return sext(longint'(next() >> 16), bits);
    endfunction
  endclass

  function automatic int sext(longint unsigned value, int width);
    longint unsigned sign;
    longint unsigned field;
    if (width >= 64) return int'(value);
    sign  = longint'(1) << (width - 1);
    field = value & ((longint'(1) << width) - 1);
    return int'(longint'(field ^ sign) - longint'(sign));
  endfunction

  // Error log shared by every component
  class gmb_vec_log;
    static int errors = 0;
    static int shown = 0;
    static longint checks = 0;
    static string first_error = "";

    static function void error(string text);
      errors++;
      if (first_error == "") first_error = text;
      if (shown < 100) begin
        $display("GMB-TB ERROR t=%0t ps %s", $time, text);
        shown++;
      end
    endfunction

    static function void check(bit ok, string text);
      checks++;
      if (!ok) error(text);
    endfunction

    static function void note(string text);
      $display("GMB-TB t=%0t ps %s", $time, text);
    endfunction

    static function void figure(string name, real value, string unit);
      $display("GMB-VEC-FIGURE %s %0.3f %s", name, value, unit);
    endfunction
  endclass

  // Named cover points, counted here and printed at the end of every test
  class gmb_vec_cover;
    static longint hits[string];

    static function void hit(string name);
      if (hits.exists(name)) hits[name]++;
      else hits[name] = 1;
    endfunction

    static function longint count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction

    static function void report();
      foreach (hits[name]) $display("GMB-COVER %s %0d", name, hits[name]);
    endfunction
  endclass

  // Directions
  localparam int DirUs = 0;
  localparam int DirDs = 1;

  // Register map
  localparam int RegId = 'h0000;
  localparam int RegIrqStatus = 'h0004;
  localparam int RegIrqEnable = 'h0008;
  localparam int RegIrqStatus2 = 'h000C;
  localparam int RegIrqEnable2 = 'h0010;
  localparam int RegErrApplied = 'h0014;
  localparam int RegErrDropAge = 'h0018;
  localparam int RegErrDropAdapt = 'h001C;
  localparam int RegErrDropIncomplete = 'h0020;
  localparam int RegErrDropBand = 'h0024;
  localparam int RegUsSyncSkip = 'h0028;
  localparam int RegUsSyncDone = 'h002C;

  localparam int DirBaseUs = 'h0400;
  localparam int DirBaseDs = 'h0800;

  localparam int RegCtrl = 'h000;
  localparam int RegStatus = 'h004;
  localparam int RegVecMask = 'h008;
  localparam int RegAdaptMask = 'h00C;
  localparam int RegLog2n = 'h010;
  localparam int RegBand = 'h014;
  localparam int RegSetTimeout = 'h018;
  localparam int RegSyncPeriod = 'h01C;
  localparam int RegSyncIndex = 'h020;
  localparam int RegSyncPhase = 'h024;
  localparam int RegSyncCount = 'h028;
  localparam int RegPilotLog2 = 'h02C;
  localparam int RegSyncScale = 'h030;
  localparam int RegDecim = 'h034;
  localparam int RegErrAge = 'h038;
  localparam int RegSetOffset = 'h040;
  localparam int RegStep = 'h050;
  localparam int RegMissing = 'h060;
  localparam int RegLate = 'h070;
  localparam int RegSize = 'h080;
  localparam int RegSat = 'h090;
  localparam int RegErrDrop = 'h0A0;
  localparam int RegFlushDrop = 'h0B0;
  localparam int RegCoefAddr = 'h0C0;
  localparam int RegCoefData = 'h0C4;
  localparam int RegPatternAddr = 'h0C8;
  localparam int RegPatternData = 'h0CC;
  localparam int RegDiagAddr = 'h0D0;
  localparam int RegDiagDRe = 'h0D4;
  localparam int RegDiagDIm = 'h0D8;
  localparam int RegDiagR = 'h0DC;
  localparam int RegDiagRExp = 'h0E0;
  localparam int RegPilot = 'h100;

  // CTRL commands
  localparam int CtrlFlush = 'h1;
  localparam int CtrlClearAll = 'h2;
  localparam int CtrlClearLineShift = 4;

  function automatic int dir_base(int dir);
    return dir == DirUs ? DirBaseUs : DirBaseDs;
  endfunction

  function automatic string dir_name(int dir);
    return dir == DirUs ? "us" : "ds";
  endfunction

  function automatic bit is_window(int addr);
    int offset;
    if (addr < DirBaseUs || addr >= DirBaseDs + 'h400) return 0;
    offset = addr & 'h3FF;
    return offset == RegCoefData || offset == RegPatternData || offset == RegDiagDRe ||
        offset == RegDiagDIm || offset == RegDiagR || offset == RegDiagRExp;
  endfunction

  function automatic int coef_addr(int tone, int row_line, int column_line);
    return (tone & 'hFFF) | ((row_line & 3) << 16) | ((column_line & 3) << 20);
  endfunction

endpackage
