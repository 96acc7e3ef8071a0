// Unit testbench of the vectoring control

module tb_vec_ctl;
  import gmb_vec_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned WindowBound = 64;
  localparam int unsigned CoefDelayMax = 40;
  localparam int unsigned PatternDelayMax = 20;
  localparam int unsigned DiagDelayMax = 40;
  localparam int unsigned MinChecks = 5000;

  // Register map as software sees it
  localparam logic [15:0] UsBase = 16'h0400;
  localparam logic [15:0] DsBase = 16'h0800;

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrIrqStatus = 16'h0004;
  localparam logic [15:0] AddrIrqEnable = 16'h0008;
  localparam logic [15:0] AddrIrqStatus2 = 16'h000C;
  localparam logic [15:0] AddrIrqEnable2 = 16'h0010;
  localparam logic [15:0] AddrErrApplied = 16'h0014;
  localparam logic [15:0] AddrErrDropAge = 16'h0018;
  localparam logic [15:0] AddrErrDropAdapt = 16'h001C;
  localparam logic [15:0] AddrErrDropIncomplete = 16'h0020;
  localparam logic [15:0] AddrErrDropBand = 16'h0024;
  localparam logic [15:0] AddrUsSyncSkip = 16'h0028;
  localparam logic [15:0] AddrUsSyncDone = 16'h002C;

  localparam logic [15:0] OffCtrl = 16'h000;
  localparam logic [15:0] OffStatus = 16'h004;
  localparam logic [15:0] OffVecMask = 16'h008;
  localparam logic [15:0] OffAdaptMask = 16'h00C;
  localparam logic [15:0] OffLog2n = 16'h010;
  localparam logic [15:0] OffBand = 16'h014;
  localparam logic [15:0] OffSetTimeout = 16'h018;
  localparam logic [15:0] OffSyncPeriod = 16'h01C;
  localparam logic [15:0] OffSyncIndex = 16'h020;
  localparam logic [15:0] OffSyncPhase = 16'h024;
  localparam logic [15:0] OffSyncCount = 16'h028;
  localparam logic [15:0] OffPilotLog2 = 16'h02C;
  localparam logic [15:0] OffSyncScale = 16'h030;
  localparam logic [15:0] OffDecim = 16'h034;
  localparam logic [15:0] OffErrAge = 16'h038;
  localparam logic [15:0] OffSetOffset = 16'h040;
  localparam logic [15:0] OffStep = 16'h050;
  localparam logic [15:0] OffMissing = 16'h060;
  localparam logic [15:0] OffLate = 16'h070;
  localparam logic [15:0] OffSize = 16'h080;
  localparam logic [15:0] OffSat = 16'h090;
  localparam logic [15:0] OffErrDrop = 16'h0A0;
  localparam logic [15:0] OffFlushDrop = 16'h0B0;
  localparam logic [15:0] OffCoefAddr = 16'h0C0;
  localparam logic [15:0] OffCoefData = 16'h0C4;
  localparam logic [15:0] OffPatternAddr = 16'h0C8;
  localparam logic [15:0] OffPatternData = 16'h0CC;
  localparam logic [15:0] OffDiagAddr = 16'h0D0;
  localparam logic [15:0] OffDiagDRe = 16'h0D4;
  localparam logic [15:0] OffDiagDIm = 16'h0D8;
  localparam logic [15:0] OffDiagR = 16'h0DC;
  localparam logic [15:0] OffDiagRExp = 16'h0E0;
  localparam logic [15:0] OffPilot = 16'h100;

  typedef enum int {
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C,
    KIND_COUNTER,
    KIND_STAGED,
    KIND_WINDOW
  } kind_e;

  typedef struct {
    logic [15:0] addr;
    kind_e       kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } reg_entry_t;

  logic                                      clk;
  logic                                      rst_n;

  // APB
  logic                [               15:0] paddr;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic                [               31:0] pwdata;
  logic                [                3:0] pstrb;
  logic                [                2:0] pprot;
  logic                [               31:0] prdata;
  logic                                      pready;
  logic                                      pslverr;
  logic                                      irq;

  // Design outputs
  gmb_vec_cfg_t                              ctl_us_cfg;
  gmb_vec_cfg_t                              ctl_ds_cfg;
  gmb_vec_live_t                             ctl_us_live;
  gmb_vec_live_t                             ctl_ds_live;
  gmb_vec_pilot_t                            ctl_us_pilot;
  gmb_vec_pilot_t                            ctl_ds_pilot;
  logic                                      ctl_us_flush;
  logic                                      ctl_ds_flush;
  logic                                      ctl_us_sync_commit;
  gmb_vec_sync_ref_t                         ctl_us_sync_ref;
  logic                                      ctl_ds_sync_commit;
  gmb_vec_sync_ref_t                         ctl_ds_sync_ref;
  logic                                      ctl_us_clear_valid;
  gmb_vec_clear_t                            ctl_us_clear;
  logic                                      ctl_ds_clear_valid;
  gmb_vec_clear_t                            ctl_ds_clear;

  // Buffer, matrix and update sides
  logic                                      us_flush_busy;
  logic                                      us_flush_done;
  logic                                      ds_flush_busy;
  logic                                      ds_flush_done;
  gmb_vec_buf_events_t                       us_buf_events;
  gmb_vec_buf_events_t                       ds_buf_events;
  gmb_vec_buf_events_t                       us_buf_events_meet;
  gmb_vec_buf_events_t                       ds_buf_events_meet;
  gmb_vec_buf_events_t                       us_buf_events_drive;
  gmb_vec_buf_events_t                       ds_buf_events_drive;
  gmb_vec_mask_t                             us_sat;
  gmb_vec_mask_t                             ds_sat;
  gmb_vec_mask_t                             us_sat_meet;
  gmb_vec_mask_t                             ds_sat_meet;
  gmb_vec_mask_t                             us_sat_drive;
  gmb_vec_mask_t                             ds_sat_drive;
  gmb_vec_upd_events_t                       upd_events;
  gmb_vec_upd_events_t                       upd_events_meet;
  gmb_vec_upd_events_t                       upd_events_drive;
  logic                                      upd_busy;
  gmb_vec_sync_ref_t                         us_sync_live;
  gmb_vec_sync_ref_t                         ds_sync_live;
  gmb_vec_mask_t                             us_clear_busy;
  gmb_vec_mask_t                             ds_clear_busy;
  logic                                      us_clear_done;
  logic                                      ds_clear_done;
  logic                                      us_clear_done_meet;
  logic                                      us_clear_done_drive;

  // Store ports
  logic                                      us_coef_valid;
  logic                                      us_coef_ready;
  gmb_vec_coef_req_t                         us_coef_req;
  logic                                      us_coef_rsp_valid;
  logic                [    VecRowWidth-1:0] us_coef_rsp_row;
  logic                                      ds_coef_valid;
  logic                                      ds_coef_ready;
  gmb_vec_coef_req_t                         ds_coef_req;
  logic                                      ds_coef_rsp_valid;
  logic                [    VecRowWidth-1:0] ds_coef_rsp_row;
  logic                                      us_pat_valid;
  logic                                      us_pat_ready;
  gmb_vec_pat_req_t                          us_pat_req;
  logic                                      us_pat_rsp_valid;
  logic                [VecPatternWidth-1:0] us_pat_rsp_data;
  logic                                      ds_pat_valid;
  logic                                      ds_pat_ready;
  gmb_vec_pat_req_t                          ds_pat_req;
  logic                                      ds_pat_rsp_valid;
  logic                [VecPatternWidth-1:0] ds_pat_rsp_data;
  logic                                      diag_valid;
  logic                                      diag_ready;
  gmb_vec_diag_req_t                         diag_req;
  logic                                      diag_rsp_valid;
  gmb_vec_diag_row_t                         diag_rsp_row;

  // Bookkeeping
  int unsigned                               errors;
  int unsigned                               checks;
  int unsigned                               longest_wait;
  int unsigned                               us_flush_pulses;
  int unsigned                               ds_flush_pulses;
  int unsigned                               us_clear_pulses;
  int unsigned                               ds_clear_pulses;
  int unsigned                               us_commits;
  int unsigned                               ds_commits;
  int unsigned                               us_coef_accepts;
  int unsigned                               ds_coef_accepts;
  int unsigned                               us_pat_accepts;
  int unsigned                               ds_pat_accepts;
  int unsigned                               diag_accepts;
  int unsigned                               clear_cycles;
  logic                [               31:0] expected_status;
  logic                [               11:0] expected_status2;
  reg_entry_t                                reg_map             [$];

  // Store contents
  logic                [    VecRowWidth-1:0] us_rows             [int];
  logic                [    VecRowWidth-1:0] ds_rows             [int];
  logic                [VecPatternWidth-1:0] us_pattern          [int];
  logic                [VecPatternWidth-1:0] ds_pattern          [int];
  gmb_vec_diag_row_t                         diag_rows           [int];
  gmb_vec_coef_req_t                         us_coef_last;
  gmb_vec_coef_req_t                         ds_coef_last;
  gmb_vec_pat_req_t                          us_pat_last;
  gmb_vec_pat_req_t                          ds_pat_last;
  gmb_vec_diag_req_t                         diag_last;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  assign us_buf_events_drive = us_buf_events | us_buf_events_meet;
  assign ds_buf_events_drive = ds_buf_events | ds_buf_events_meet;
  assign us_sat_drive = us_sat | us_sat_meet;
  assign ds_sat_drive = ds_sat | ds_sat_meet;
  assign upd_events_drive = upd_events | upd_events_meet;
  assign us_clear_done_drive = us_clear_done | us_clear_done_meet;

  gmb_vec_ctl u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .irq                  (irq),
      .ctl_us_cfg           (ctl_us_cfg),
      .ctl_ds_cfg           (ctl_ds_cfg),
      .ctl_us_live          (ctl_us_live),
      .ctl_ds_live          (ctl_ds_live),
      .ctl_us_pilot         (ctl_us_pilot),
      .ctl_ds_pilot         (ctl_ds_pilot),
      .ctl_us_flush         (ctl_us_flush),
      .us_ctl_flush_busy    (us_flush_busy),
      .us_ctl_flush_done    (us_flush_done),
      .us_ctl_buf_events    (us_buf_events_drive),
      .ctl_ds_flush         (ctl_ds_flush),
      .ds_ctl_flush_busy    (ds_flush_busy),
      .ds_ctl_flush_done    (ds_flush_done),
      .ds_ctl_buf_events    (ds_buf_events_drive),
      .us_ctl_sat           (us_sat_drive),
      .ds_ctl_sat           (ds_sat_drive),
      .ctl_us_sync_commit   (ctl_us_sync_commit),
      .ctl_us_sync_ref      (ctl_us_sync_ref),
      .us_ctl_sync_ref      (us_sync_live),
      .ctl_ds_sync_commit   (ctl_ds_sync_commit),
      .ctl_ds_sync_ref      (ctl_ds_sync_ref),
      .ds_ctl_sync_ref      (ds_sync_live),
      .ctl_us_pat_req_valid (us_pat_valid),
      .us_ctl_pat_req_ready (us_pat_ready),
      .ctl_us_pat_req       (us_pat_req),
      .us_ctl_pat_rsp_valid (us_pat_rsp_valid),
      .us_ctl_pat_rsp_data  (us_pat_rsp_data),
      .ctl_ds_pat_req_valid (ds_pat_valid),
      .ds_ctl_pat_req_ready (ds_pat_ready),
      .ctl_ds_pat_req       (ds_pat_req),
      .ds_ctl_pat_rsp_valid (ds_pat_rsp_valid),
      .ds_ctl_pat_rsp_data  (ds_pat_rsp_data),
      .ctl_us_coef_req_valid(us_coef_valid),
      .us_ctl_coef_req_ready(us_coef_ready),
      .ctl_us_coef_req      (us_coef_req),
      .us_ctl_coef_rsp_valid(us_coef_rsp_valid),
      .us_ctl_coef_rsp_row  (us_coef_rsp_row),
      .ctl_us_clear_valid   (ctl_us_clear_valid),
      .ctl_us_clear         (ctl_us_clear),
      .us_ctl_clear_busy    (us_clear_busy),
      .us_ctl_clear_done    (us_clear_done_drive),
      .ctl_ds_coef_req_valid(ds_coef_valid),
      .ds_ctl_coef_req_ready(ds_coef_ready),
      .ctl_ds_coef_req      (ds_coef_req),
      .ds_ctl_coef_rsp_valid(ds_coef_rsp_valid),
      .ds_ctl_coef_rsp_row  (ds_coef_rsp_row),
      .ctl_ds_clear_valid   (ctl_ds_clear_valid),
      .ctl_ds_clear         (ctl_ds_clear),
      .ds_ctl_clear_busy    (ds_clear_busy),
      .ds_ctl_clear_done    (ds_clear_done),
      .ctl_diag_req_valid   (diag_valid),
      .diag_ctl_req_ready   (diag_ready),
      .ctl_diag_req         (diag_req),
      .diag_ctl_rsp_valid   (diag_rsp_valid),
      .diag_ctl_rsp_row     (diag_rsp_row),
      .upd_ctl_events       (upd_events_drive),
      .upd_ctl_busy         (upd_busy)
  );

  import "DPI-C" function int tb_vec_ctl_header(
    input string name,
    output int unsigned value
  );

  // Reference helpers
  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  function automatic int unsigned term_of(input int unsigned row_line, input int unsigned column);
    return (column < row_line) ? column : column - 1;
  endfunction

  function automatic logic [VecRowWidth-1:0] default_row(input int row, input int direction);
    logic [VecRowWidth-1:0] value;
    for (int unsigned word = 0; word < VecRowWidth / 32; word++) begin
      value[word*32+:32] = 32'(row) * 32'h9E37_79B9 + 32'(word * 7919 + direction * 104729);
    end
    return value;
  endfunction

  function automatic gmb_vec_diag_row_t default_diag(input int row);
    gmb_vec_diag_row_t value;
    value.d_re = 32'(row) * 32'h0101_0457;
    value.d_im = ~(32'(row) * 32'h00AB_CDEF);
    value.r_valid = row[0];
    value.r_exp = 6'(row + 14);
    value.r_re = 16'(row * 31);
    value.r_im = 16'(row * 17 + 5);
    return value;
  endfunction

  function automatic logic [VecPatternWidth-1:0] default_pattern(input int tone,
                                                                 input int direction);
    return 8'(tone * 37 + direction * 101 + 3);
  endfunction

  function automatic logic [35:0] delta_of(input logic [15:0] re, input logic [15:0] im);
    return {{2{re[15]}}, re, {2{im[15]}}, im};
  endfunction

  // Coefficient stores with random acceptance and response delays
  int unsigned us_coef_wait;
  logic us_coef_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_coef_ready <= 1'b0;
      us_coef_rsp_valid <= 1'b0;
      us_coef_busy <= 1'b0;
      us_coef_rsp_row <= '0;
    end else begin
      us_coef_rsp_valid <= 1'b0;
      if (us_coef_busy) begin
        if (us_coef_wait == 0) begin
          logic [VecRowWidth-1:0] row;
          int key;
          key = int'(us_coef_last.row);
          row = us_rows.exists(key) ? us_rows[key] : default_row(key, 0);
          for (int unsigned term = 0; term < VecTerms; term++) begin
            if (us_coef_last.op == COEF_OP_WRITE && us_coef_last.term_en[term]) begin
              row[term*32+:16] = us_coef_last.data[term][33:18];
              row[term*32+16+:16] = us_coef_last.data[term][15:0];
            end
          end
          if (us_coef_last.op == COEF_OP_WRITE) us_rows[key] = row;
          us_coef_rsp_row <= row;
          us_coef_rsp_valid <= 1'b1;
          us_coef_busy <= 1'b0;
        end else begin
          us_coef_wait <= us_coef_wait - 1;
        end
        if (us_coef_valid && us_coef_ready) begin
          errors++;
          $error("second us coef request in one access");
        end
        us_coef_ready <= ($urandom_range(0, 3) == 0);
      end else if (us_coef_valid && us_coef_ready) begin
        us_coef_last <= us_coef_req;
        us_coef_accepts <= us_coef_accepts + 1;
        us_coef_busy <= 1'b1;
        us_coef_wait <= $urandom_range(0, CoefDelayMax);
        us_coef_ready <= 1'b0;
      end else begin
        us_coef_ready <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  int unsigned ds_coef_wait;
  logic ds_coef_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_coef_ready <= 1'b0;
      ds_coef_rsp_valid <= 1'b0;
      ds_coef_busy <= 1'b0;
      ds_coef_rsp_row <= '0;
    end else begin
      ds_coef_rsp_valid <= 1'b0;
      if (ds_coef_busy) begin
        if (ds_coef_wait == 0) begin
          logic [VecRowWidth-1:0] row;
          int key;
          key = int'(ds_coef_last.row);
          row = ds_rows.exists(key) ? ds_rows[key] : default_row(key, 1);
          for (int unsigned term = 0; term < VecTerms; term++) begin
            if (ds_coef_last.op == COEF_OP_WRITE && ds_coef_last.term_en[term]) begin
              row[term*32+:16] = ds_coef_last.data[term][33:18];
              row[term*32+16+:16] = ds_coef_last.data[term][15:0];
            end
          end
          if (ds_coef_last.op == COEF_OP_WRITE) ds_rows[key] = row;
          ds_coef_rsp_row <= row;
          ds_coef_rsp_valid <= 1'b1;
          ds_coef_busy <= 1'b0;
        end else begin
          ds_coef_wait <= ds_coef_wait - 1;
        end
        if (ds_coef_valid && ds_coef_ready) begin
          errors++;
          $error("second ds coef request in one access");
        end
        ds_coef_ready <= ($urandom_range(0, 3) == 0);
      end else if (ds_coef_valid && ds_coef_ready) begin
        ds_coef_last <= ds_coef_req;
        ds_coef_accepts <= ds_coef_accepts + 1;
        ds_coef_busy <= 1'b1;
        ds_coef_wait <= $urandom_range(0, CoefDelayMax);
        ds_coef_ready <= 1'b0;
      end else begin
        ds_coef_ready <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  // Pattern stores
  int unsigned us_pat_wait;
  logic us_pat_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_pat_ready <= 1'b0;
      us_pat_rsp_valid <= 1'b0;
      us_pat_busy <= 1'b0;
      us_pat_rsp_data <= '0;
    end else begin
      us_pat_rsp_valid <= 1'b0;
      if (us_pat_busy) begin
        if (us_pat_wait == 0) begin
          int key;
          key = int'(us_pat_last.tone);
          if (us_pat_last.write) begin
            us_pattern[key] = us_pat_last.data;
            us_pat_rsp_data <= $urandom;
          end else begin
            us_pat_rsp_data <= us_pattern.exists(key) ? us_pattern[key] : default_pattern(key, 0);
          end
          us_pat_rsp_valid <= 1'b1;
          us_pat_busy <= 1'b0;
        end else begin
          us_pat_wait <= us_pat_wait - 1;
        end
        if (us_pat_valid && us_pat_ready) begin
          errors++;
          $error("second us pat request in one access");
        end
        us_pat_ready <= ($urandom_range(0, 3) == 0);
      end else if (us_pat_valid && us_pat_ready) begin
        us_pat_last <= us_pat_req;
        us_pat_accepts <= us_pat_accepts + 1;
        us_pat_busy <= 1'b1;
        us_pat_wait <= $urandom_range(0, PatternDelayMax);
        us_pat_ready <= 1'b0;
      end else begin
        us_pat_ready <= ($urandom_range(0, 2) != 0);
      end
    end
  end

  int unsigned ds_pat_wait;
  logic ds_pat_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_pat_ready <= 1'b0;
      ds_pat_rsp_valid <= 1'b0;
      ds_pat_busy <= 1'b0;
      ds_pat_rsp_data <= '0;
    end else begin
      ds_pat_rsp_valid <= 1'b0;
      if (ds_pat_busy) begin
        if (ds_pat_wait == 0) begin
          int key;
          key = int'(ds_pat_last.tone);
          if (ds_pat_last.write) begin
            ds_pattern[key] = ds_pat_last.data;
            ds_pat_rsp_data <= $urandom;
          end else begin
            ds_pat_rsp_data <= ds_pattern.exists(key) ? ds_pattern[key] : default_pattern(key, 1);
          end
          ds_pat_rsp_valid <= 1'b1;
          ds_pat_busy <= 1'b0;
        end else begin
          ds_pat_wait <= ds_pat_wait - 1;
        end
        if (ds_pat_valid && ds_pat_ready) begin
          errors++;
          $error("second ds pat request in one access");
        end
        ds_pat_ready <= ($urandom_range(0, 3) == 0);
      end else if (ds_pat_valid && ds_pat_ready) begin
        ds_pat_last <= ds_pat_req;
        ds_pat_accepts <= ds_pat_accepts + 1;
        ds_pat_busy <= 1'b1;
        ds_pat_wait <= $urandom_range(0, PatternDelayMax);
        ds_pat_ready <= 1'b0;
      end else begin
        ds_pat_ready <= ($urandom_range(0, 2) != 0);
      end
    end
  end

  // Direct-path store
  int unsigned diag_wait;
  logic diag_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_ready <= 1'b0;
      diag_rsp_valid <= 1'b0;
      diag_busy <= 1'b0;
      diag_rsp_row <= '0;
    end else begin
      diag_rsp_valid <= 1'b0;
      if (diag_busy) begin
        if (diag_wait == 0) begin
          gmb_vec_diag_row_t row;
          int key;
          key = int'(diag_last.row);
          row = diag_rows.exists(key) ? diag_rows[key] : default_diag(key);
          if (diag_last.op == DIAG_OP_WRITE) begin
            row.d_re = diag_last.re[31:0];
            row.d_im = diag_last.im[31:0];
            row.r_valid = 1'b1;
            row.r_exp = 6'd20;
            row.r_re = row.d_re[15:0] ^ 16'h5A5A;
            row.r_im = row.d_im[15:0] ^ 16'hA5A5;
            diag_rows[key] = row;
          end
          diag_rsp_row <= row;
          diag_rsp_valid <= 1'b1;
          diag_busy <= 1'b0;
        end else begin
          diag_wait <= diag_wait - 1;
        end
        if (diag_valid && diag_ready) begin
          errors++;
          $error("second diag request in one access");
        end
        diag_ready <= ($urandom_range(0, 3) == 0);
      end else if (diag_valid && diag_ready) begin
        diag_last <= diag_req;
        diag_accepts <= diag_accepts + 1;
        diag_busy <= 1'b1;
        diag_wait <= $urandom_range(0, DiagDelayMax);
        diag_ready <= 1'b0;
      end else begin
        diag_ready <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  // Clears: busy on the lines touched for a while, then a done pulse
  int unsigned us_clear_left;
  int unsigned ds_clear_left;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_clear_busy <= '0;
      us_clear_done <= 1'b0;
      us_clear_left <= 0;
    end else begin
      us_clear_done <= 1'b0;
      if (ctl_us_clear_valid) begin
        us_clear_pulses <= us_clear_pulses + 1;
        us_clear_busy   <= ctl_us_clear.all ? 4'hF : ctl_us_clear.lines;
        us_clear_left   <= clear_cycles;
      end else if (us_clear_busy != '0) begin
        if (us_clear_left == 0) begin
          us_clear_busy <= '0;
          us_clear_done <= 1'b1;
        end else begin
          us_clear_left <= us_clear_left - 1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_clear_busy <= '0;
      ds_clear_done <= 1'b0;
      ds_clear_left <= 0;
    end else begin
      ds_clear_done <= 1'b0;
      if (ctl_ds_clear_valid) begin
        ds_clear_pulses <= ds_clear_pulses + 1;
        ds_clear_busy   <= ctl_ds_clear.all ? 4'hF : ctl_ds_clear.lines;
        ds_clear_left   <= clear_cycles;
      end else if (ds_clear_busy != '0) begin
        if (ds_clear_left == 0) begin
          ds_clear_busy <= '0;
          ds_clear_done <= 1'b1;
        end else begin
          ds_clear_left <= ds_clear_left - 1;
        end
      end
    end
  end

  // Flushes, timed as the buffer
  // Busy rises the cycle after a taken command and done pulses in the drop
  // cycle, with busy still high. A command while busy, the drop cycle
  // included, is counted but has no effect.
  int unsigned us_flush_left;
  int unsigned ds_flush_left;
  int unsigned us_flush_taken;
  int unsigned ds_flush_taken;
  int unsigned us_flush_at_drop;
  int unsigned ds_flush_at_drop;

  assign us_flush_done = us_flush_busy && us_flush_left == 0;
  assign ds_flush_done = ds_flush_busy && ds_flush_left == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_flush_busy <= 1'b0;
      us_flush_left <= 0;
    end else begin
      if (ctl_us_flush) us_flush_pulses <= us_flush_pulses + 1;
      if (ctl_us_flush && us_flush_done) us_flush_at_drop <= us_flush_at_drop + 1;
      if (us_flush_done) begin
        us_flush_busy <= 1'b0;
      end else if (us_flush_busy) begin
        us_flush_left <= us_flush_left - 1;
      end else if (ctl_us_flush) begin
        us_flush_taken <= us_flush_taken + 1;
        us_flush_busy  <= 1'b1;
        us_flush_left  <= 12;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_flush_busy <= 1'b0;
      ds_flush_left <= 0;
    end else begin
      if (ctl_ds_flush) ds_flush_pulses <= ds_flush_pulses + 1;
      if (ctl_ds_flush && ds_flush_done) ds_flush_at_drop <= ds_flush_at_drop + 1;
      if (ds_flush_done) begin
        ds_flush_busy <= 1'b0;
      end else if (ds_flush_busy) begin
        ds_flush_left <= ds_flush_left - 1;
      end else if (ctl_ds_flush) begin
        ds_flush_taken <= ds_flush_taken + 1;
        ds_flush_busy  <= 1'b1;
        ds_flush_left  <= 7;
      end
    end
  end

  // Sync trackers take the committed reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_sync_live <= '0;
      ds_sync_live <= '0;
    end else begin
      if (ctl_us_sync_commit) begin
        us_sync_live <= ctl_us_sync_ref;
        us_commits   <= us_commits + 1;
      end
      if (ctl_ds_sync_commit) begin
        ds_sync_live <= ctl_ds_sync_ref;
        ds_commits   <= ds_commits + 1;
      end
    end
  end

  // APB master
  // The access phase of a register access is one cycle, and the meet
  // drivers put an event into exactly that cycle.
  bit meet_armed;
  gmb_vec_buf_events_t meet_us_buf;
  gmb_vec_buf_events_t meet_ds_buf;
  gmb_vec_mask_t meet_us_sat;
  gmb_vec_mask_t meet_ds_sat;
  gmb_vec_upd_events_t meet_upd;
  logic meet_us_clear_done;

  task automatic apb_phases(input logic [15:0] addr, input logic write, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    int unsigned waits;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom);
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    if (meet_armed) begin
      us_buf_events_meet = meet_us_buf;
      ds_buf_events_meet = meet_ds_buf;
      us_sat_meet = meet_us_sat;
      ds_sat_meet = meet_ds_sat;
      upd_events_meet = meet_upd;
      us_clear_done_meet = meet_us_clear_done;
    end
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 4 * WindowBound) break;
    end
    rdata = prdata;
    error = pslverr;
    if (waits + 2 > longest_wait) longest_wait = waits + 2;
    check(waits + 2 <= WindowBound, $sformatf("access to %h took %0d cycles", addr, waits + 2));
    @(negedge clk);
    meet_armed = 1'b0;
    us_buf_events_meet = '0;
    ds_buf_events_meet = '0;
    us_sat_meet = '0;
    ds_sat_meet = '0;
    upd_events_meet = '0;
    us_clear_done_meet = 1'b0;
  endtask

  task automatic apb(input logic [15:0] addr, input logic write, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    @(negedge clk);
    apb_phases(addr, write, data, strb, rdata, error);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb(addr, 1'b1, data, 4'b1111, rdata, error);
    check(!error, $sformatf("write %h to %h refused", data, addr));
  endtask

  task automatic write_refused(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb(addr, 1'b1, data, 4'b1111, rdata, error);
    check(error, $sformatf("write %h to %h taken, expected PSLVERR", data, addr));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic error;
    apb(addr, 1'b0, '0, 4'b0000, rdata, error);
    check(!error && rdata === expected, $sformatf(
          "read %h: %h err %0b, expected %h", addr, rdata, error, expected));
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] rdata);
    logic error;
    apb(addr, 1'b0, '0, 4'b0000, rdata, error);
    check(!error, $sformatf("read %h refused", addr));
  endtask

  task automatic read_refused(input logic [15:0] addr);
    logic [31:0] rdata;
    logic error;
    apb(addr, 1'b0, '0, 4'b0000, rdata, error);
    check(error, $sformatf("read %h taken, expected PSLVERR", addr));
  endtask

  // Register table of the specification
  function automatic void add_reg(input logic [15:0] addr, input kind_e kind,
                                  input logic [31:0] reset_value, input logic [31:0] mask);
    reg_entry_t entry;
    entry.addr = addr;
    entry.kind = kind;
    entry.reset_value = reset_value;
    entry.mask = mask;
    reg_map.push_back(entry);
  endfunction

  function automatic void build_map();
    add_reg(AddrId, KIND_RO, 32'h4756_5831, '0);
    add_reg(AddrIrqStatus, KIND_W1C, 0, 32'hFFFF_FFFF);
    add_reg(AddrIrqEnable, KIND_RW, 0, 32'hFFFF_FFFF);
    add_reg(AddrIrqStatus2, KIND_W1C, 0, 32'h0000_0FFF);
    add_reg(AddrIrqEnable2, KIND_RW, 0, 32'h0000_0FFF);
    for (logic [15:0] addr = AddrErrApplied; addr <= AddrUsSyncDone; addr += 4) begin
      add_reg(addr, KIND_COUNTER, 0, 32'h0000_FFFF);
    end
    for (int direction = 0; direction < 2; direction++) begin
      logic [15:0] base;
      bit up;
      up   = (direction == 0);
      base = up ? UsBase : DsBase;
      add_reg(base + OffCtrl, KIND_WO, 0, 32'h0000_00F3);
      add_reg(base + OffStatus, KIND_RO, 0, '0);
      add_reg(base + OffVecMask, KIND_RW, 0, 32'hF);
      add_reg(base + OffAdaptMask, KIND_RW, 0, 32'hF);
      add_reg(base + OffLog2n, KIND_RW, 13, 32'hF);
      add_reg(base + OffBand, KIND_RW, 32'h0FFF_0000, 32'h0FFF_0FFF);
      add_reg(base + OffSetTimeout, KIND_RW, 0, 32'h00FF_FFFF);
      add_reg(base + OffSyncPeriod, KIND_RW, 257, 32'h1FF);
      add_reg(base + OffSyncIndex, KIND_STAGED, 0, 32'hFFFF);
      add_reg(base + OffSyncPhase, KIND_STAGED, 0, 32'h1FF);
      add_reg(base + OffSyncCount, KIND_STAGED, 0, 32'hFFFF);
      add_reg(base + OffPilotLog2, KIND_RW, 0, 32'hF);
      if (!up) add_reg(base + OffSyncScale, KIND_RW, 0, 32'hF);
      add_reg(base + OffDecim, KIND_RW, 0, 32'h7);
      if (!up) add_reg(base + OffErrAge, KIND_RW, 4, 32'hF);
      for (int line = 0; line < 4; line++) begin
        add_reg(base + OffSetOffset + 16'(4 * line), KIND_RW, 0, 32'hFFFF);
        add_reg(base + OffStep + 16'(4 * line), KIND_RW, 32'h404, 32'hF0F);
        add_reg(base + OffMissing + 16'(4 * line), KIND_COUNTER, 0, 32'hFFFF);
        add_reg(base + OffLate + 16'(4 * line), KIND_COUNTER, 0, 32'hFFFF);
        add_reg(base + OffSize + 16'(4 * line), KIND_COUNTER, 0, 32'hFFFF);
        add_reg(base + OffSat + 16'(4 * line), KIND_COUNTER, 0, 32'hFFFF);
        if (!up) add_reg(base + OffErrDrop + 16'(4 * line), KIND_COUNTER, 0, 32'hFFFF);
        for (int word = 0; word < 8; word++) begin
          add_reg(base + OffPilot + 16'(32 * line + 4 * word), KIND_RW, 0, 32'hFFFF_FFFF);
        end
      end
      add_reg(base + OffFlushDrop, KIND_COUNTER, 0, 32'hFFFF);
      add_reg(base + OffCoefAddr, KIND_RW, 0, 32'h0033_0FFF);
      add_reg(base + OffCoefData, KIND_WINDOW, 0, '0);
      add_reg(base + OffPatternAddr, KIND_RW, 0, 32'hFFF);
      add_reg(base + OffPatternData, KIND_WINDOW, 0, '0);
      if (up) begin
        add_reg(base + OffDiagAddr, KIND_RW, 0, 32'h0003_0FFF);
        add_reg(base + OffDiagDRe, KIND_WINDOW, 0, '0);
        add_reg(base + OffDiagDIm, KIND_WINDOW, 0, '0);
        add_reg(base + OffDiagR, KIND_WINDOW, 0, '0);
        add_reg(base + OffDiagRExp, KIND_WINDOW, 0, '0);
      end
    end
  endfunction

  function automatic int find_reg(input logic [15:0] addr);
    foreach (reg_map[index]) begin
      if (reg_map[index].addr == addr) return index;
    end
    return -1;
  endfunction

  // A value that every range check takes
  function automatic logic [31:0] legal_value(input logic [15:0] addr, input logic [31:0] value);
    logic [15:0] offset;
    offset = addr & 16'h03FF;
    if (addr >= UsBase && offset == OffLog2n) return 32'(9 + value % 5) | (value & ~32'hF);
    if (addr >= UsBase && offset == OffPilotLog2) return 32'(value % 9) | (value & ~32'hF);
    if (addr >= UsBase && offset == OffBand) begin
      logic [11:0] low;
      logic [11:0] high;
      low  = value[11:0];
      high = value[27:16];
      if (low > high) return {value[31:28], low, value[15:12], high};
    end
    return value;
  endfunction

  // Configuration outputs seen by the rest of the block
  function automatic logic [31:0] output_of(input logic [15:0] addr, output bit known);
    gmb_vec_cfg_t cfg;
    gmb_vec_live_t live;
    gmb_vec_pilot_t pilot;
    logic [15:0] offset;
    int line;
    known = 1'b1;
    offset = addr & 16'h03FF;
    cfg = (addr < DsBase) ? ctl_us_cfg : ctl_ds_cfg;
    live = (addr < DsBase) ? ctl_us_live : ctl_ds_live;
    pilot = (addr < DsBase) ? ctl_us_pilot : ctl_ds_pilot;
    line = int'(offset[3:2]);
    if (offset >= OffPilot) begin
      return pilot[offset[6:5]][32*offset[4:2]+:32];
    end
    case (offset & 16'h3F0)
      OffSetOffset: return 32'(live.set_offset[line]);
      OffStep: return {20'b0, cfg.dstep[line], 4'b0, cfg.step[line]};
      default: ;
    endcase
    case (offset)
      OffVecMask: return 32'(cfg.vec_mask);
      OffAdaptMask: return 32'(cfg.adapt_mask);
      OffLog2n: return 32'(cfg.log2n);
      OffBand: return {4'b0, cfg.band_hi, 4'b0, cfg.band_lo};
      OffSetTimeout: return 32'(live.set_timeout);
      OffSyncPeriod: return 32'(live.sync_period);
      OffPilotLog2: return 32'(live.pilot_log2);
      OffSyncScale: return 32'(live.sync_scale);
      OffDecim: return 32'(cfg.decim);
      OffErrAge: return 32'(live.err_age);
      default: known = 1'b0;
    endcase
    return '0;
  endfunction

  // The C header against this map
  task automatic header_expect(input string name, input logic [31:0] expected);
    int unsigned value;
    int known;
    known = tb_vec_ctl_header(name, value);
    check(known == 1 && value == expected, $sformatf(
          "header %s is %h, expected %h", name, value, expected));
  endtask

  task automatic test_header();
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_ID)", AddrId);
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_STATUS)", AddrIrqStatus);
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_ENABLE)", AddrIrqEnable);
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_STATUS2)", AddrIrqStatus2);
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_IRQ_ENABLE2)", AddrIrqEnable2);
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_ERR_APPLIED)", AddrErrApplied);
    header_expect("GMB_VEC_GLOBAL_REG(GMB_VEC_US_SYNC_DONE)", AddrUsSyncDone);
    header_expect("GMB_VEC_ID_VALUE", 32'h4756_5831);
    header_expect("GMB_VEC_US_REG(GMB_VEC_CTRL)", UsBase + OffCtrl);
    header_expect("GMB_VEC_US_REG(GMB_VEC_LOG2N)", UsBase + OffLog2n);
    header_expect("GMB_VEC_US_REG(GMB_VEC_SYNC_COUNT)", UsBase + OffSyncCount);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_SYNC_SCALE)", DsBase + OffSyncScale);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_ERR_AGE)", DsBase + OffErrAge);
    header_expect("GMB_VEC_US_REG(GMB_VEC_SET_OFFSET(3))", UsBase + OffSetOffset + 12);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_STEP(2))", DsBase + OffStep + 8);
    header_expect("GMB_VEC_US_REG(GMB_VEC_MISSING(1))", UsBase + OffMissing + 4);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_LATE(3))", DsBase + OffLate + 12);
    header_expect("GMB_VEC_US_REG(GMB_VEC_SIZE(0))", UsBase + OffSize);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_SAT(2))", DsBase + OffSat + 8);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_ERR_DROP(1))", DsBase + OffErrDrop + 4);
    header_expect("GMB_VEC_US_REG(GMB_VEC_FLUSH_DROP)", UsBase + OffFlushDrop);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_COEF_DATA)", DsBase + OffCoefData);
    header_expect("GMB_VEC_US_REG(GMB_VEC_PATTERN_DATA)", UsBase + OffPatternData);
    header_expect("GMB_VEC_US_REG(GMB_VEC_DIAG_R_EXP)", UsBase + OffDiagRExp);
    header_expect("GMB_VEC_DS_REG(GMB_VEC_PILOT(3, 7))", DsBase + OffPilot + 3 * 32 + 7 * 4);
    header_expect("GMB_VEC_CTRL_CLEAR_LINE_MASK", 32'h0000_00F0);
    header_expect("GMB_VEC_STATUS_UPDATE_BUSY_MASK", 32'h0000_0100);
    header_expect("GMB_VEC_BAND_HI_MASK", 32'h0FFF_0000);
    header_expect("GMB_VEC_BAND_RESET", 32'h0FFF_0000);
    header_expect("GMB_VEC_LOG2N_RESET", 13);
    header_expect("GMB_VEC_SYNC_PERIOD_RESET", 257);
    header_expect("GMB_VEC_ERR_AGE_RESET", 4);
    header_expect("GMB_VEC_STEP_RESET", 32'h404);
    header_expect("GMB_VEC_STEP_DSTEP_MASK", 32'h0000_0F00);
    header_expect("GMB_VEC_COEF_ADDR_COLUMN_MASK", 32'h0030_0000);
    header_expect("GMB_VEC_COEF_DIAGONAL", 32'h0000_4000);
    header_expect("GMB_VEC_DIAG_ADDR_LINE_MASK", 32'h0003_0000);
    header_expect("GMB_VEC_DIAG_R_EXP_VALID_MASK", 32'h8000_0000);
    header_expect("GMB_VEC_IRQ_DS_SAT_MASK", 32'hF000_0000);
    header_expect("GMB_VEC_IRQ2_US_SYNC_DONE_MASK", 32'h0000_0800);
    header_expect("GMB_VEC_IRQ2_DS_VEC_REFUSED_MASK", 32'h0000_0400);
    header_expect("GMB_VEC_PATTERN_IM_SIGN(3)", 32'h0000_0080);
  endtask

  // Reset values and access types of every register
  task automatic test_reset_values();
    foreach (reg_map[index]) begin
      reg_entry_t entry;
      entry = reg_map[index];
      case (entry.kind)
        KIND_WO: read_refused(entry.addr);
        KIND_WINDOW: ;
        default: read_expect(entry.addr, entry.reset_value);
      endcase
    end
  endtask

  task automatic test_access_types();
    logic [31:0] rdata;
    logic [31:0] value;
    logic error;
    bit known;
    foreach (reg_map[index]) begin
      reg_entry_t entry;
      entry = reg_map[index];
      value = legal_value(entry.addr, $urandom);
      case (entry.kind)
        KIND_RW: begin
          // A partial strobe is refused and changes nothing
          apb(entry.addr, 1'b1, ~value, 4'($urandom_range(0, 14)), rdata, error);
          check(error, $sformatf("partial strobe write to %h taken", entry.addr));
          read_expect(entry.addr, entry.reset_value);
          write_ok(entry.addr, value);
          read_expect(entry.addr, value & entry.mask);
          rdata = output_of(entry.addr, known);
          if (known && entry.addr >= UsBase) begin
            check(rdata == (value & entry.mask), $sformatf(
                  "output of %h is %h, expected %h", entry.addr, rdata, value & entry.mask));
          end
        end
        KIND_RO: begin
          read_value(entry.addr, rdata);
          write_refused(entry.addr, value);
          read_expect(entry.addr, rdata);
        end
        default: ;
      endcase
    end
  endtask

  // Every word with no register fails, and so do unaligned addresses
  task automatic test_unmapped();
    logic [31:0] rdata;
    logic error;
    for (int block = 0; block < 3; block++) begin
      for (int word = 0; word < 256; word++) begin
        logic [15:0] addr;
        addr = 16'(block * 16'h400 + word * 4);
        if (find_reg(addr) < 0) begin
          read_refused(addr);
          write_refused(addr, $urandom);
        end
      end
    end
    repeat (100) begin
      logic [15:0] addr;
      addr = 16'($urandom_range(16'h0C00, 16'hFFFC)) & 16'hFFFC;
      read_refused(addr);
      write_refused(addr, $urandom);
    end
    repeat (100) begin
      logic [15:0] addr;
      addr = 16'($urandom) | 16'(1 + $urandom_range(0, 2));
      apb(addr, 1'($urandom), $urandom, 4'b1111, rdata, error);
      check(error, $sformatf("unaligned access to %h taken", addr));
    end
  endtask

  // Value checks
  task automatic test_ranges();
    for (int direction = 0; direction < 2; direction++) begin
      logic [15:0] base;
      base = direction == 0 ? UsBase : DsBase;
      for (int value = 0; value < 16; value++) begin
        if (value >= 9 && value <= 13) write_ok(base + OffLog2n, 32'(value) | 32'hFFF0);
        else write_refused(base + OffLog2n, 32'(value));
      end
      write_ok(base + OffLog2n, 11);
      read_expect(base + OffLog2n, 11);
      for (int value = 0; value < 16; value++) begin
        if (value <= 8) write_ok(base + OffPilotLog2, 32'(value));
        else write_refused(base + OffPilotLog2, 32'(value));
      end
      read_expect(base + OffPilotLog2, 8);
      write_ok(base + OffBand, 32'h0100_0100);
      write_refused(base + OffBand, 32'h00FF_0100);
      write_refused(base + OffBand, 32'h0000_0FFF);
      read_expect(base + OffBand, 32'h0100_0100);
      write_ok(base + OffBand, 32'hF123_F045);
      read_expect(base + OffBand, 32'h0123_0045);
      write_ok(base + OffBand, 32'h0FFF_0000);
    end
  endtask

  // Sync reference staging and commit
  task automatic test_sync();
    int unsigned commits_before;
    for (int direction = 0; direction < 2; direction++) begin
      logic [15:0] base;
      logic [15:0] index;
      logic [ 8:0] phase;
      logic [15:0] count;
      base = direction == 0 ? UsBase : DsBase;
      repeat (8) begin
        index = 16'($urandom);
        count = 16'($urandom);
        phase = 9'($urandom_range(0, 256));
        write_ok(base + OffSyncPeriod, 257);
        commits_before = direction == 0 ? us_commits : ds_commits;
        write_ok(base + OffSyncIndex, {16'hBEEF, index});
        write_ok(base + OffSyncPhase, {23'h7F, phase});
        check((direction == 0 ? us_commits : ds_commits) == commits_before,
              "staged write committed early");
        write_ok(base + OffSyncCount, {16'hDEAD, count});
        repeat (2) @(posedge clk);
        check((direction == 0 ? us_commits : ds_commits) == commits_before + 1,
              "SYNC_COUNT did not commit exactly once");
        check((direction == 0 ? us_sync_live : ds_sync_live) == {index, phase, count},
              "committed reference differs from the staged one");
        read_expect(base + OffSyncIndex, 32'(index));
        read_expect(base + OffSyncPhase, 32'(phase));
        read_expect(base + OffSyncCount, 32'(count));
      end

      // Phase not below the period
      commits_before = direction == 0 ? us_commits : ds_commits;
      write_ok(base + OffSyncPeriod, 100);
      write_ok(base + OffSyncPhase, 100);
      write_refused(base + OffSyncCount, 5);
      write_ok(base + OffSyncPhase, 99);
      write_ok(base + OffSyncIndex, 16'h1234);
      write_ok(base + OffSyncCount, 7);
      repeat (2) @(posedge clk);
      check((direction == 0 ? us_commits : ds_commits) == commits_before + 1,
            "refused commit reached the matrix");
      read_expect(base + OffSyncIndex, 16'h1234);
      read_expect(base + OffSyncPhase, 99);
      read_expect(base + OffSyncCount, 7);
      write_ok(base + OffSyncPeriod, 0);
      write_ok(base + OffSyncPhase, 0);
      write_refused(base + OffSyncCount, 8);
      read_expect(base + OffSyncCount, 7);
      write_ok(base + OffSyncPeriod, 257);
    end
  endtask

  // Commands, clears and the refusals they cause
  task automatic test_commands();
    logic [31:0] rdata;
    for (int direction = 0; direction < 2; direction++) begin
      logic [15:0] base;
      int unsigned flushes;
      int unsigned clears;
      int unsigned event_bit;
      base = direction == 0 ? UsBase : DsBase;
      event_bit = direction;

      // Flush, also while one runs
      flushes = direction == 0 ? us_flush_pulses : ds_flush_pulses;
      write_ok(base + OffCtrl, 32'h1);
      read_expect(base + OffStatus, 32'h1);
      write_ok(base + OffCtrl, 32'h1);
      repeat (30) @(posedge clk);
      check((direction == 0 ? us_flush_pulses : ds_flush_pulses) == flushes + 2,
            "flush commands lost");
      read_expect(base + OffStatus, 32'h0);
      expected_status2[6+event_bit] = 1'b1;
      read_expect(AddrIrqStatus2, 32'(expected_status2));
      write_ok(AddrIrqStatus2, 32'(1) << (6 + event_bit));
      expected_status2[6+event_bit] = 1'b0;

      // Clear of lines 1 and 3, then a refused clear, mask changes and a flush
      clear_cycles = 200;
      clears = direction == 0 ? us_clear_pulses : ds_clear_pulses;
      write_ok(base + OffVecMask, 32'h2);
      write_ok(base + OffCtrl, 32'hA0);
      check((direction == 0 ? ctl_us_clear : ctl_ds_clear) == {1'b0, 4'hA}, "clear lines wrong");
      read_expect(base + OffStatus, 32'hA2);
      write_refused(base + OffCtrl, 32'h10);
      write_refused(base + OffCtrl, 32'h3);
      write_refused(base + OffVecMask, 32'hA);
      read_expect(base + OffVecMask, 32'h2);
      expected_status2[9+event_bit] = 1'b1;
      write_refused(base + OffVecMask, 32'h8);
      write_ok(base + OffVecMask, 32'h3);
      read_expect(base + OffVecMask, 32'h3);
      write_ok(base + OffVecMask, 32'h1);
      write_ok(base + OffVecMask, 32'h5);
      write_ok(base + OffVecMask, 32'h4);
      read_expect(base + OffVecMask, 32'h4);
      read_expect(AddrIrqStatus2, 32'(expected_status2));
      check((direction == 0 ? us_clear_pulses : ds_clear_pulses) == clears + 1,
            "refused clear reached the store");
      repeat (220) @(posedge clk);
      read_expect(base + OffStatus, 32'h0);
      expected_status2[4+event_bit] = 1'b1;
      read_expect(AddrIrqStatus2, 32'(expected_status2));
      write_ok(base + OffVecMask, 32'hF);
      write_ok(base + OffVecMask, 32'h0);

      // Clear of everything
      clear_cycles = 60;
      write_ok(base + OffCtrl, 32'h2);
      check((direction == 0 ? ctl_us_clear.all : ctl_ds_clear.all), "clear all lost");
      read_expect(base + OffStatus, 32'hF2);
      write_refused(base + OffVecMask, 32'h1);
      write_refused(base + OffCtrl, 32'h12);
      repeat (80) @(posedge clk);
      write_ok(base + OffVecMask, 32'h1);
      write_ok(base + OffVecMask, 32'h0);
      expected_status2[4+event_bit] = 1'b1;
      check((direction == 0 ? us_clear_pulses : ds_clear_pulses) == clears + 2,
            "clear pulses wrong");
      read_expect(AddrIrqStatus2, 32'(expected_status2));
      write_ok(AddrIrqStatus2, 32'hFFF);
      expected_status2 = '0;
      read_expect(AddrIrqStatus2, 0);
    end

    // Update busy shows upstream only
    upd_busy = 1'b1;
    read_expect(UsBase + OffStatus, 32'h100);
    read_expect(DsBase + OffStatus, 32'h0);
    upd_busy = 1'b0;
    read_expect(UsBase + OffStatus, 32'h0);
  endtask

  // A second FLUSH whose pulse reaches the buffer one cycle before the drop
  // of a running flush, in the drop cycle or one cycle after it. Only the
  // last starts a new flush, and STATUS must fall with the drop that ends
  // the flushes.
  task automatic test_flush_at_drop();
    logic [31:0] rdata;
    logic error;
    for (int direction = 0; direction < 2; direction++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        logic [15:0] base;
        int unsigned pulses;
        int unsigned taken;
        int unsigned at_drop;
        int unsigned lead;
        base = direction == 0 ? UsBase : DsBase;
        pulses = direction == 0 ? us_flush_pulses : ds_flush_pulses;
        taken = direction == 0 ? us_flush_taken : ds_flush_taken;
        at_drop = direction == 0 ? us_flush_at_drop : ds_flush_at_drop;

        write_ok(base + OffCtrl, 32'h1);

        // A setup phase that starts in cycle X puts the pulse in X + 2
        lead = 2 - offset;
        do begin
          @(negedge clk);
        end while (!(direction == 0 ? us_flush_busy && us_flush_left == lead :
                     ds_flush_busy && ds_flush_left == lead));
        apb_phases(base + OffCtrl, 1'b1, 32'h1, 4'b1111, rdata, error);
        psel = 1'b0;
        penable = 1'b0;
        check(!error, "second flush refused");

        read_expect(base + OffStatus, offset == 1 ? 32'h1 : 32'h0);
        check((direction == 0 ? us_flush_at_drop : ds_flush_at_drop) == at_drop + (offset == 0),
              $sformatf("flush pulse at offset %0d from the drop missed its cycle", offset));
        repeat (30) @(posedge clk);
        read_expect(base + OffStatus, 32'h0);
        check((direction == 0 ? us_flush_pulses : ds_flush_pulses) == pulses + 2,
              "flush commands lost");
        check((direction == 0 ? us_flush_taken : ds_flush_taken) == taken + (offset == 1 ? 2 : 1),
              "flush taken count wrong");
        expected_status2[6+direction] = 1'b1;
        read_expect(AddrIrqStatus2, 32'(expected_status2));
        write_ok(AddrIrqStatus2, 32'(1) << (6 + direction));
        expected_status2[6+direction] = 1'b0;
      end
    end
  endtask

  // A reset between a FLUSH write and its pulse sends nothing and leaves
  // STATUS clear
  task automatic test_flush_reset();
    int unsigned pulses;
    pulses = us_flush_pulses;
    write_ok(UsBase + OffCtrl, 32'h1);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    read_expect(UsBase + OffStatus, 32'h0);
    check(us_flush_pulses == pulses, "flush pulse left through a reset");
    expected_status2 = '0;
    read_expect(AddrIrqStatus2, 32'h0);
  endtask

  // Counters: events, clears, meetings and saturation
  int unsigned expected_line[2][5][4];
  int unsigned expected_flush_drop[2];
  int unsigned expected_global[7];

  function automatic int unsigned saturate(input int unsigned value);
    return value > 16'hFFFF ? 16'hFFFF : value;
  endfunction

  task automatic drive_events(input int unsigned cycles);
    repeat (cycles) begin
      gmb_vec_buf_events_t us_value;
      gmb_vec_buf_events_t ds_value;
      gmb_vec_mask_t us_sat_value;
      gmb_vec_mask_t ds_sat_value;
      gmb_vec_upd_events_t upd_value;
      us_value = ($urandom_range(0, 1) == 0) ? '0 : gmb_vec_buf_events_t'($urandom);
      ds_value = ($urandom_range(0, 1) == 0) ? '0 : gmb_vec_buf_events_t'($urandom);
      us_sat_value = 4'($urandom);
      ds_sat_value = 4'($urandom);
      upd_value = ($urandom_range(0, 1) == 0) ? '0 : gmb_vec_upd_events_t'($urandom);
      @(negedge clk);
      us_buf_events = us_value;
      ds_buf_events = ds_value;
      us_sat = us_sat_value;
      ds_sat = ds_sat_value;
      upd_events = upd_value;
      for (int line = 0; line < 4; line++) begin
        expected_line[0][0][line] += us_value.missing[line];
        expected_line[0][1][line] += us_value.late[line];
        expected_line[0][2][line] += us_value.size[line];
        expected_line[0][3][line] += us_sat_value[line];
        expected_line[1][0][line] += ds_value.missing[line];
        expected_line[1][1][line] += ds_value.late[line];
        expected_line[1][2][line] += ds_value.size[line];
        expected_line[1][3][line] += ds_sat_value[line];
        expected_line[1][4][line] += upd_value.drop_age[line] | upd_value.drop_adapt[line] |
            upd_value.drop_incomplete[line] | upd_value.drop_band[line];
      end
      expected_flush_drop[0] += us_value.flush_drop;
      expected_flush_drop[1] += ds_value.flush_drop;
      expected_global[0] += $countones(upd_value.applied);
      expected_global[1] += $countones(upd_value.drop_age);
      expected_global[2] += $countones(upd_value.drop_adapt);
      expected_global[3] += $countones(upd_value.drop_incomplete);
      expected_global[4] += $countones(upd_value.drop_band);
      expected_global[5] += upd_value.sync_skip;
      expected_global[6] += upd_value.sync_done;
      expected_status |= {
        ds_sat_value,
        ds_value.size,
        ds_value.late,
        ds_value.missing,
        us_sat_value,
        us_value.size,
        us_value.late,
        us_value.missing
      };
      expected_status2[3:0] |= upd_value.drop_age | upd_value.drop_adapt |
          upd_value.drop_incomplete | upd_value.drop_band;
      expected_status2[8] |= upd_value.sync_skip;
      expected_status2[11] |= upd_value.sync_done;
    end
    @(negedge clk);
    us_buf_events = '0;
    ds_buf_events = '0;
    us_sat = '0;
    ds_sat = '0;
    upd_events = '0;
  endtask

  task automatic check_counters();
    for (int direction = 0; direction < 2; direction++) begin
      logic [15:0] base;
      base = direction == 0 ? UsBase : DsBase;
      for (int group = 0; group < 5; group++) begin
        if (direction == 0 && group == 4) continue;
        for (int line = 0; line < 4; line++) begin
          read_expect(base + OffMissing + 16'(16 * group + 4 * line), saturate(
                      expected_line[direction][group][line]));
        end
      end
      read_expect(base + OffFlushDrop, saturate(expected_flush_drop[direction]));
    end
    for (int counter = 0; counter < 7; counter++) begin
      read_expect(AddrErrApplied + 16'(4 * counter), saturate(expected_global[counter]));
    end
  endtask

  task automatic clear_counter(input logic [15:0] addr);
    write_ok(addr, $urandom);
  endtask

  task automatic test_counters();
    logic [31:0] rdata;
    logic error;
    drive_events(200);
    check_counters();

    // Any write clears one counter and leaves the others
    clear_counter(UsBase + OffLate + 4);
    expected_line[0][1][1] = 0;
    clear_counter(DsBase + OffErrDrop + 12);
    expected_line[1][4][3] = 0;
    clear_counter(DsBase + OffFlushDrop);
    expected_flush_drop[1] = 0;
    clear_counter(AddrErrDropBand);
    expected_global[4] = 0;
    apb(UsBase + OffSat, 1'b1, 0, 4'b0011, rdata, error);
    check(error, "counter write with a partial strobe taken");
    check_counters();

    // A clear in the cycle of an event leaves 0
    meet_us_sat = 4'b0001;
    meet_ds_buf = '0;
    meet_ds_buf.missing = 4'b0100;
    meet_us_buf = '0;
    meet_us_buf.flush_drop = 1'b1;
    meet_ds_sat = '0;
    meet_upd = '0;
    meet_upd.applied = 4'b1111;
    meet_upd.drop_band = 4'b0010;
    meet_us_clear_done = 1'b0;
    meet_armed = 1'b1;
    clear_counter(UsBase + OffSat);
    expected_line[0][3][0] = 0;
    expected_line[1][0][2] += 1;
    expected_line[1][4][1] += 1;
    expected_flush_drop[0] += 1;
    expected_global[0] += 4;
    expected_global[4] += 1;
    expected_status[12] = 1'b1;
    expected_status[18] = 1'b1;
    expected_status2[1] = 1'b1;
    check_counters();
    for (int direction = 0; direction < 2; direction++) begin
      for (int group = 0; group < 5; group++) begin
        for (int line = 0; line < 4; line++) begin
          gmb_vec_buf_events_t us_value;
          gmb_vec_buf_events_t ds_value;
          gmb_vec_mask_t one;
          logic [15:0] addr;
          if (direction == 0 && group == 4) continue;
          one = 4'(1 << line);
          us_value = '0;
          ds_value = '0;
          meet_us_sat = '0;
          meet_ds_sat = '0;
          meet_upd = '0;
          case (group)
            0:
            if (direction == 0) us_value.missing = one;
            else ds_value.missing = one;
            1:
            if (direction == 0) us_value.late = one;
            else ds_value.late = one;
            2:
            if (direction == 0) us_value.size = one;
            else ds_value.size = one;
            3:
            if (direction == 0) meet_us_sat = one;
            else meet_ds_sat = one;
            default: meet_upd.drop_adapt = one;
          endcase
          meet_us_buf = us_value;
          meet_ds_buf = ds_value;
          meet_armed = 1'b1;
          addr = (direction == 0 ? UsBase : DsBase) + OffMissing + 16'(16 * group + 4 * line);
          clear_counter(addr);
          expected_line[direction][group][line] = 0;
          expected_global[2] += (group == 4);
          expected_status |= {
            meet_ds_sat,
            ds_value.size,
            ds_value.late,
            ds_value.missing,
            meet_us_sat,
            us_value.size,
            us_value.late,
            us_value.missing
          };
          expected_status2[3:0] |= meet_upd.drop_adapt;
          read_expect(addr, 0);
        end
      end
    end
    for (int counter = 0; counter < 7; counter++) begin
      gmb_vec_upd_events_t value;
      value = '0;
      case (counter)
        0: value.applied = 4'b1011;
        1: value.drop_age = 4'b0001;
        2: value.drop_adapt = 4'b1000;
        3: value.drop_incomplete = 4'b0110;
        4: value.drop_band = 4'b1111;
        5: value.sync_skip = 1'b1;
        default: value.sync_done = 1'b1;
      endcase
      meet_upd = value;
      meet_us_buf = '0;
      meet_ds_buf = '0;
      meet_us_sat = '0;
      meet_ds_sat = '0;
      meet_armed = 1'b1;
      clear_counter(AddrErrApplied + 16'(4 * counter));
      for (int line = 0; line < 4; line++) begin
        expected_line[1][4][line] += value.drop_age[line] | value.drop_adapt[line] |
            value.drop_incomplete[line] | value.drop_band[line];
      end
      expected_status2[3:0] |= value.drop_age | value.drop_adapt | value.drop_incomplete |
          value.drop_band;
      expected_status2[8] |= value.sync_skip;
      expected_status2[11] |= value.sync_done;
      for (int other = 0; other < 7; other++) begin
        if (other == counter) expected_global[other] = 0;
      end
      read_expect(AddrErrApplied + 16'(4 * counter), 0);
    end
    check_counters();

    // Saturation: one event per cycle on a line, four per cycle on a total
    @(negedge clk);
    us_sat = 4'b0100;
    upd_events = '0;
    upd_events.applied = 4'b1111;
    repeat (16'hFFFF + 3) @(negedge clk);
    us_sat = '0;
    upd_events = '0;
    expected_line[0][3][2] += 16'hFFFF + 3;
    expected_global[0] += 4 * (16'hFFFF + 3);
    expected_status[14] = 1'b1;
    check_counters();
    read_expect(UsBase + OffSat + 8, 32'hFFFF);
    read_expect(AddrErrApplied, 32'hFFFF);
    drive_events(20);
    check_counters();
    clear_counter(UsBase + OffSat + 8);
    expected_line[0][3][2] = 0;
    clear_counter(AddrErrApplied);
    expected_global[0] = 0;
    check_counters();
  endtask

  // Interrupt status, enables and the level output
  task automatic test_interrupts();
    logic [31:0] enable;
    logic [11:0] enable2;
    read_expect(AddrIrqStatus, expected_status);
    read_expect(AddrIrqStatus2, 32'(expected_status2));

    // Clear some bits while others stay
    repeat (10) begin
      logic [31:0] clear;
      logic [11:0] clear2;
      drive_events(3);
      clear  = $urandom;
      clear2 = 12'($urandom);
      write_ok(AddrIrqStatus, clear);
      expected_status &= ~clear;
      write_ok(AddrIrqStatus2, 32'(clear2) | 32'hFFFF_F000);
      expected_status2 &= ~clear2;
      read_expect(AddrIrqStatus, expected_status);
      read_expect(AddrIrqStatus2, 32'(expected_status2));
    end

    // An event in the cycle of the clearing write keeps its bit
    write_ok(AddrIrqStatus, 32'hFFFF_FFFF);
    write_ok(AddrIrqStatus2, 32'hFFF);
    meet_us_buf = '0;
    meet_us_buf.late = 4'b0010;
    meet_ds_buf = '0;
    meet_us_sat = '0;
    meet_ds_sat = 4'b1000;
    meet_upd = '0;
    meet_us_clear_done = 1'b0;
    meet_armed = 1'b1;
    expected_line[0][1][1] += 1;
    expected_line[1][3][3] += 1;
    write_ok(AddrIrqStatus, 32'hFFFF_FFFF);
    expected_status = 32'h8000_0020;
    read_expect(AddrIrqStatus, expected_status);
    meet_us_buf = '0;
    meet_ds_sat = '0;
    meet_upd = '0;
    meet_upd.sync_done = 1'b1;
    meet_upd.drop_age = 4'b0100;
    meet_us_clear_done = 1'b1;
    meet_armed = 1'b1;
    expected_line[1][4][2] += 1;
    expected_global[1] += 1;
    expected_global[6] += 1;
    write_ok(AddrIrqStatus2, 32'hFFF);
    expected_status2 = 12'h814;
    read_expect(AddrIrqStatus2, 32'(expected_status2));
    check_counters();

    // Level output against random enables
    repeat (40) begin
      drive_events($urandom_range(0, 1));
      enable  = ($urandom_range(0, 1) == 0) ? 32'(1) << $urandom_range(0, 31) : $urandom;
      enable2 = ($urandom_range(0, 1) == 0) ? 12'(1) << $urandom_range(0, 11) : 12'($urandom);
      if ($urandom_range(0, 3) == 0) begin
        logic [31:0] clear;
        clear = $urandom;
        write_ok(AddrIrqStatus, clear);
        expected_status &= ~clear;
      end
      write_ok(AddrIrqEnable, enable);
      write_ok(AddrIrqEnable2, 32'(enable2));
      read_expect(AddrIrqEnable, enable);
      read_expect(AddrIrqEnable2, 32'(enable2));
      @(negedge clk);
      check(irq === (|(expected_status & enable) || |(expected_status2 & enable2)), $sformatf(
            "irq %b with status %h/%h enable %h/%h",
            irq,
            expected_status,
            expected_status2,
            enable,
            enable2
            ));
    end
    write_ok(AddrIrqEnable, 0);
    write_ok(AddrIrqEnable2, 0);
    @(negedge clk);
    check(irq === 1'b0, "irq without enables");
  endtask

  // Coefficient and pattern windows against the store models
  task automatic test_coef_window(input int direction, input int accesses);
    logic [15:0] base;
    logic [31:0] rdata;
    logic error;
    base = direction == 0 ? UsBase : DsBase;
    repeat (accesses) begin
      int unsigned tone;
      int unsigned row_line;
      int unsigned column;
      int unsigned term;
      int unsigned accepts;
      logic [31:0] value;
      logic [VecRowWidth-1:0] row;
      int key;
      tone = $urandom_range(0, 4095);
      if ($urandom_range(0, 1) == 0) tone = $urandom_range(0, 3);
      row_line = $urandom_range(0, 3);
      column = $urandom_range(0, 3);
      term = term_of(row_line, column);
      key = int'({12'(tone), 2'(row_line)});
      write_ok(base + OffCoefAddr, 32'(tone) | (32'(row_line) << 16) | (32'(column) << 20));
      read_expect(base + OffCoefAddr, 32'(tone) | (32'(row_line) << 16) | (32'(column) << 20));
      accepts = direction == 0 ? us_coef_accepts : ds_coef_accepts;
      value   = $urandom;
      if ($urandom_range(0, 1) == 0) begin
        write_ok(base + OffCoefData, value);
        if (row_line == column) begin
          check((direction == 0 ? us_coef_accepts : ds_coef_accepts) == accepts,
                "diagonal write reached the store");
        end else begin
          gmb_vec_coef_req_t request;
          request = direction == 0 ? us_coef_last : ds_coef_last;
          check((direction == 0 ? us_coef_accepts : ds_coef_accepts) == accepts + 1,
                "coefficient write not one request");
          check(
              request.op == COEF_OP_WRITE && request.row == 14'(key) &&
                    request.term_en == 3'(1 << term),
              $sformatf("coefficient write request %p", request));
          for (int unsigned other = 0; other < VecTerms; other++) begin
            check(request.data[other] == ((other == term) ? delta_of(value[15:0], value[31:16]
                  ) : '0), "coefficient write data wrong");
          end
          row = direction == 0 ? us_rows[key] : ds_rows[key];
          check(row[32*term+:32] == value, "coefficient store holds the wrong word");
        end
      end else begin
        if (row_line == column) begin
          read_expect(base + OffCoefData, 32'h0000_4000);
          check((direction == 0 ? us_coef_accepts : ds_coef_accepts) == accepts,
                "diagonal read reached the store");
        end else begin
          if (direction == 0) row = us_rows.exists(key) ? us_rows[key] : default_row(key, 0);
          else row = ds_rows.exists(key) ? ds_rows[key] : default_row(key, 1);
          read_expect(base + OffCoefData, row[32*term+:32]);
          check((direction == 0 ? us_coef_accepts : ds_coef_accepts) == accepts + 1,
                "coefficient read not one request");
          check(
              (direction == 0 ? us_coef_last.op : ds_coef_last.op) == COEF_OP_READ &&
                    (direction == 0 ? us_coef_last.row : ds_coef_last.row) == 14'(key),
              "coefficient read request wrong");
        end
      end
    end
    // Partial strobes never reach the store
    begin
      int unsigned accepts;
      write_ok(base + OffCoefAddr, 32'h0010_0005);
      accepts = direction == 0 ? us_coef_accepts : ds_coef_accepts;
      apb(base + OffCoefData, 1'b1, $urandom, 4'b0111, rdata, error);
      check(error, "partial strobe coefficient write taken");
      check((direction == 0 ? us_coef_accepts : ds_coef_accepts) == accepts,
            "refused coefficient write reached the store");
    end
  endtask

  task automatic test_pattern_window(input int direction);
    logic [15:0] base;
    logic [31:0] rdata;
    logic error;
    int unsigned tone;
    int unsigned accepts;
    base = direction == 0 ? UsBase : DsBase;
    tone = 4090;
    write_ok(base + OffPatternAddr, 32'hFFFF_F000 | 32'(tone));
    read_expect(base + OffPatternAddr, tone);
    for (int step = 0; step < 12; step++) begin
      logic [7:0] value;
      value   = 8'($urandom);
      accepts = direction == 0 ? us_pat_accepts : ds_pat_accepts;
      write_ok(base + OffPatternData, {24'($urandom), value});
      check((direction == 0 ? us_pat_accepts : ds_pat_accepts) == accepts + 1,
            "pattern write not one request");
      check((direction == 0 ? us_pat_last : ds_pat_last) == {1'b1, 12'(tone), value},
            "pattern write request wrong");
      tone = (tone + 1) % 4096;
      read_expect(base + OffPatternAddr, tone);
    end
    write_ok(base + OffPatternAddr, 4090);
    for (int step = 0; step < 12; step++) begin
      int key;
      key = (4090 + step) % 4096;
      read_expect(base + OffPatternData, direction == 0 ? us_pattern[key] : ds_pattern[key]);
    end
    read_expect(base + OffPatternAddr, 6);
    for (int step = 0; step < 40; step++) begin
      tone = $urandom_range(0, 4095);
      write_ok(base + OffPatternAddr, tone);
      if (direction == 0) begin
        read_expect(base + OffPatternData, us_pattern.exists(tone
                    ) ? us_pattern[tone] : default_pattern(tone, 0));
      end else begin
        read_expect(base + OffPatternData, ds_pattern.exists(tone
                    ) ? ds_pattern[tone] : default_pattern(tone, 1));
      end
      read_expect(base + OffPatternAddr, (tone + 1) % 4096);
    end
    accepts = direction == 0 ? us_pat_accepts : ds_pat_accepts;
    apb(base + OffPatternData, 1'b1, 0, 4'b0001, rdata, error);
    check(error, "partial strobe pattern write taken");
    check((direction == 0 ? us_pat_accepts : ds_pat_accepts) == accepts,
          "refused pattern write reached the store");
    read_expect(base + OffPatternAddr, (tone + 1) % 4096);
  endtask

  task automatic test_diag_window();
    logic [31:0] rdata;
    logic error;
    repeat (60) begin
      int unsigned tone;
      int unsigned line;
      int key;
      int unsigned accepts;
      gmb_vec_diag_row_t row;
      tone = $urandom_range(0, 4095);
      if ($urandom_range(0, 1) == 0) tone = $urandom_range(0, 2);
      line = $urandom_range(0, 3);
      key  = int'({12'(tone), 2'(line)});
      write_ok(UsBase + OffDiagAddr, 32'hFFFC_F000 | 32'(tone) | (32'(line) << 16));
      read_expect(UsBase + OffDiagAddr, 32'(tone) | (32'(line) << 16));
      if ($urandom_range(0, 2) == 0) begin
        logic [31:0] re;
        logic [31:0] im;
        re = $urandom;
        im = $urandom;
        accepts = diag_accepts;
        write_ok(UsBase + OffDiagDRe, re);
        check(diag_accepts == accepts, "staged real part reached the store");
        write_ok(UsBase + OffDiagDIm, im);
        check(diag_accepts == accepts + 1, "direct-path write not one request");
        check(
            diag_last.op == DIAG_OP_WRITE && diag_last.row == 14'(key) &&
                  diag_last.re == {{2{re[31]}}, re} && diag_last.im == {{2{im[31]}}, im},
            "direct-path write request wrong");
      end
      row = diag_rows.exists(key) ? diag_rows[key] : default_diag(key);
      accepts = diag_accepts;
      read_expect(UsBase + OffDiagDRe, row.d_re);
      check(
          diag_accepts == accepts + 1 && diag_last.op == DIAG_OP_READ && diag_last.row == 14'(key),
          "direct-path read request wrong");
      read_expect(UsBase + OffDiagDIm, row.d_im);
      read_expect(UsBase + OffDiagR, {row.r_im, row.r_re});
      read_expect(UsBase + OffDiagRExp, {row.r_valid, 25'b0, row.r_exp});
      check(diag_accepts == accepts + 1, "snapshot reads reached the store");
    end
    write_refused(UsBase + OffDiagR, 1);
    write_refused(UsBase + OffDiagRExp, 1);
    apb(UsBase + OffDiagDIm, 1'b1, 0, 4'b1110, rdata, error);
    check(error, "partial strobe direct-path write taken");
  endtask

  // Windows of both directions and every register in one random stream
  task automatic test_mixed_stream();
    repeat (150) begin
      case ($urandom_range(
          0, 4
      ))
        0: test_coef_window(0, 1);
        1: test_coef_window(1, 1);
        2: begin
          int unsigned tone;
          tone = $urandom_range(0, 4095);
          write_ok(DsBase + OffPatternAddr, tone);
          read_expect(DsBase + OffPatternData, ds_pattern.exists(tone
                      ) ? ds_pattern[tone] : default_pattern(tone, 1));
        end
        3: read_expect(AddrId, 32'h4756_5831);
        default: begin
          logic [31:0] value;
          value = $urandom & 32'hF;
          write_ok(UsBase + OffAdaptMask, value);
          read_expect(UsBase + OffAdaptMask, value);
        end
      endcase
    end
  endtask

  // Back-to-back transfers with no idle cycle
  task automatic test_back_to_back();
    logic [31:0] rdata;
    logic error;
    @(negedge clk);
    apb_phases(UsBase + OffSetTimeout, 1'b1, 32'h00AB_CDEF, 4'b1111, rdata, error);
    check(!error, "first back-to-back write refused");
    apb_phases(UsBase + OffSetTimeout, 1'b0, 0, 4'b0000, rdata, error);
    check(!error && rdata == 32'h00AB_CDEF, "back-to-back read wrong");
    apb_phases(DsBase + OffCoefData, 1'b0, 0, 4'b0000, rdata, error);
    check(!error, "back-to-back window read refused");
    apb_phases(AddrId, 1'b0, 0, 4'b0000, rdata, error);
    check(!error && rdata == 32'h4756_5831, "back-to-back ID read wrong");
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Reset in mid-traffic, with a transfer waiting through the reset
  task automatic test_reset_in_traffic();
    logic [31:0] rdata;
    logic error;
    write_ok(UsBase + OffVecMask, 32'h7);
    write_ok(AddrIrqEnable, 32'hFFFF_FFFF);

    // A window access cut by reset
    fork
      begin
        @(negedge clk);
        paddr = UsBase + OffCoefData;
        pwrite = 1'b0;
        pstrb = 4'b0000;
        psel = 1'b1;
        penable = 1'b0;
        @(negedge clk);
        penable = 1'b1;
      end
      begin
        repeat (3) @(posedge clk);
        #(ClockPeriod / 4);
        rst_n = 1'b0;
      end
    join
    repeat (5) begin
      @(negedge clk);
      check(pready === 1'b0 && irq === 1'b0, "pready or irq high in reset");
      check(
          ctl_us_flush === 1'b0 && ctl_us_clear_valid === 1'b0 && ctl_us_sync_commit === 1'b0 &&
                us_coef_valid === 1'b0 && diag_valid === 1'b0,
          "command or request in reset");
    end

    // The master starts a new transfer whose setup falls in reset
    paddr = UsBase + OffVecMask;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0, "pready high in reset");
    end
    rst_n = 1'b1;
    while (pready !== 1'b1) @(posedge clk);
    check(prdata == 0 && pslverr === 1'b0, "transfer through reset read wrong");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expected_status = '0;
    expected_status2 = '0;
    foreach (expected_line[direction, group, line]) expected_line[direction][group][line] = 0;
    expected_flush_drop = '{0, 0};
    expected_global = '{default: 0};

    // Reset again and access in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    paddr = AddrId;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready === 1'b1 && prdata == 32'h4756_5831, "first access after reset failed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    test_reset_values();
  endtask

  // The reset starts high for a moment so that its fall resets every flop
  // whatever the simulator's initial values.
  initial begin
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    us_buf_events = '0;
    ds_buf_events = '0;
    us_sat = '0;
    ds_sat = '0;
    upd_events = '0;
    us_buf_events_meet = '0;
    ds_buf_events_meet = '0;
    us_sat_meet = '0;
    ds_sat_meet = '0;
    upd_events_meet = '0;
    us_clear_done_meet = 1'b0;
    upd_busy = 1'b0;
    meet_armed = 1'b0;
    errors = 0;
    checks = 0;
    longest_wait = 0;
    expected_status = '0;
    expected_status2 = '0;
    clear_cycles = 100;
    build_map();
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    check(pready === 1'b0 && irq === 1'b0, "pready or irq high in reset");
    @(negedge clk);
    rst_n = 1'b1;

    test_header();
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_ranges();
    test_sync();
    test_commands();
    test_flush_at_drop();
    test_counters();
    test_interrupts();
    test_coef_window(0, 150);
    test_coef_window(1, 150);
    test_pattern_window(0);
    test_pattern_window(1);
    test_diag_window();
    test_mixed_stream();
    test_back_to_back();
    test_reset_in_traffic();
    test_flush_reset();

    $display("tb_vec_ctl: %0d checks, %0d errors, longest access %0d cycles", checks, errors,
             longest_wait);
    if (errors == 0 && checks >= MinChecks) begin
      $display("GMB-RESULT PASS");
    end else begin
      $display("GMB-RESULT FAIL");
      $error("tb_vec_ctl failed");
    end
    $finish;
  end

endmodule
