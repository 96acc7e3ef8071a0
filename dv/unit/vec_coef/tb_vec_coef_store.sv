// One coefficient store against a reference store written from the specification

module tb_vec_coef_store
  import gmb_vec_pkg::*;
#(
    parameter bit          UPSTREAM = 1'b1,
    parameter int unsigned SEED     = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  localparam int unsigned HotTones = 5;
  localparam int unsigned HotRows = HotTones * VecLines;
  localparam int unsigned ApbBound = 64;
  localparam int unsigned CoefMeetWindow = 8;
  localparam int unsigned DiagMeetWindow = 24;
  localparam int unsigned RateWindow = 2000;
  localparam int unsigned TrafficCycles = 30000;
  localparam int unsigned HotToneList[HotTones] = '{0, 1, 2, 2048, 4095};

  typedef logic [VecRowWidth-1:0] coef_row_t;

  typedef struct {
    gmb_vec_coef_req_t req;
    int unsigned       start;
  } coef_item_t;

  typedef struct {
    gmb_vec_diag_req_t req;
    int unsigned       start;
  } diag_item_t;

  typedef struct {
    coef_row_t   row;
    int unsigned start;
  } coef_expect_t;

  typedef struct {
    gmb_vec_diag_row_t row;
    int unsigned       start;
  } diag_expect_t;

  // Design
  logic                                    rst_n;
  logic                                    mat_coef_rd_valid;
  logic              [VecRowAddrWidth-1:0] mat_coef_rd_row;
  logic              [    VecRowWidth-1:0] coef_mat_rd_data;
  logic                                    upd_coef_req_valid;
  logic                                    coef_upd_req_ready;
  gmb_vec_coef_req_t                       upd_coef_req;
  logic                                    ctl_coef_req_valid;
  logic                                    coef_ctl_req_ready;
  gmb_vec_coef_req_t                       ctl_coef_req;
  logic                                    coef_ctl_rsp_valid;
  logic              [    VecRowWidth-1:0] coef_ctl_rsp_row;
  logic                                    ctl_coef_clear_valid;
  gmb_vec_clear_t                          ctl_coef_clear;
  gmb_vec_mask_t                           coef_ctl_clear_busy;
  logic                                    coef_ctl_clear_done;
  logic                                    mat_diag_rd_valid;
  logic              [VecRowAddrWidth-1:0] mat_diag_rd_row;
  gmb_vec_diag_row_t                       diag_mat_rd_data;
  logic                                    upd_diag_req_valid;
  logic                                    diag_upd_req_ready;
  gmb_vec_diag_req_t                       upd_diag_req;
  logic                                    diag_upd_rsp_valid;
  gmb_vec_diag_row_t                       diag_upd_rsp_row;
  logic                                    ctl_diag_req_valid;
  logic                                    diag_ctl_req_ready;
  gmb_vec_diag_req_t                       ctl_diag_req;
  logic                                    diag_ctl_rsp_valid;
  gmb_vec_diag_row_t                       diag_ctl_rsp_row;

  gmb_vec_coef #(
      .UPSTREAM(UPSTREAM)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mat_coef_rd_valid   (mat_coef_rd_valid),
      .mat_coef_rd_row     (mat_coef_rd_row),
      .coef_mat_rd_data    (coef_mat_rd_data),
      .upd_coef_req_valid  (upd_coef_req_valid),
      .coef_upd_req_ready  (coef_upd_req_ready),
      .upd_coef_req        (upd_coef_req),
      .ctl_coef_req_valid  (ctl_coef_req_valid),
      .coef_ctl_req_ready  (coef_ctl_req_ready),
      .ctl_coef_req        (ctl_coef_req),
      .coef_ctl_rsp_valid  (coef_ctl_rsp_valid),
      .coef_ctl_rsp_row    (coef_ctl_rsp_row),
      .ctl_coef_clear_valid(ctl_coef_clear_valid),
      .ctl_coef_clear      (ctl_coef_clear),
      .coef_ctl_clear_busy (coef_ctl_clear_busy),
      .coef_ctl_clear_done (coef_ctl_clear_done),
      .mat_diag_rd_valid   (mat_diag_rd_valid),
      .mat_diag_rd_row     (mat_diag_rd_row),
      .diag_mat_rd_data    (diag_mat_rd_data),
      .upd_diag_req_valid  (upd_diag_req_valid),
      .diag_upd_req_ready  (diag_upd_req_ready),
      .upd_diag_req        (upd_diag_req),
      .diag_upd_rsp_valid  (diag_upd_rsp_valid),
      .diag_upd_rsp_row    (diag_upd_rsp_row),
      .ctl_diag_req_valid  (ctl_diag_req_valid),
      .diag_ctl_req_ready  (diag_ctl_req_ready),
      .ctl_diag_req        (ctl_diag_req),
      .diag_ctl_rsp_valid  (diag_ctl_rsp_valid),
      .diag_ctl_rsp_row    (diag_ctl_rsp_row)
  );

  // Clear acceptances, seen only to learn where each clear falls in the
  // order of the other requests on its row
  logic                       probe_coef_clear;
  logic [VecRowAddrWidth-1:0] probe_coef_clear_row;
  logic [       VecTerms-1:0] probe_coef_clear_terms;
  logic                       probe_diag_clear;
  logic [VecRowAddrWidth-1:0] probe_diag_clear_row;

  assign probe_coef_clear       = u_dut.u_store.clr_grant;
  assign probe_coef_clear_row   = u_dut.u_store.clr_coef_req_row;
  assign probe_coef_clear_terms = u_dut.u_store.clr_coef_req_term_en;

  if (UPSTREAM) begin : g_diag_probe
    assign probe_diag_clear     = u_dut.g_diag.u_diag.clr_grant;
    assign probe_diag_clear_row = u_dut.g_diag.u_diag.clr_diag_req_row;
  end else begin : g_no_diag_probe
    assign probe_diag_clear     = 1'b0;
    assign probe_diag_clear_row = '0;
  end

  // Reference store
  int unsigned       cycle;
  int unsigned       hot_row              [HotRows];
  coef_row_t         coef_model           [HotRows];
  gmb_vec_diag_row_t diag_model           [HotRows];
  coef_row_t         coef_versions        [HotRows] [$];
  gmb_vec_diag_row_t diag_versions        [HotRows] [$];
  int unsigned       coef_seen            [HotRows];
  int unsigned       diag_seen            [HotRows];
  bit                mat_check_on;
  bit                hot_check_on;

  coef_item_t        ctl_coef_todo        [      $];
  coef_item_t        upd_coef_todo        [      $];
  diag_item_t        ctl_diag_todo        [      $];
  diag_item_t        upd_diag_todo        [      $];
  coef_expect_t      ctl_coef_expect      [      $];
  diag_expect_t      ctl_diag_expect      [      $];
  diag_expect_t      upd_diag_expect      [      $];

  bit                random_on;
  bit                stream_on;
  bit                chase_on;
  int unsigned       coef_last_taken      [HotRows];
  int unsigned       diag_last_taken      [HotRows];
  int unsigned       coef_meetings        [      3];
  int unsigned       diag_meetings        [      3];
  int unsigned       stream_index;
  int unsigned       diag_stream_index;
  int unsigned       ctl_coef_start;
  int unsigned       upd_coef_start;
  int unsigned       ctl_diag_start;
  int unsigned       upd_diag_start;
  int unsigned       apb_latency_max;
  int unsigned       upd_coef_taken;
  int unsigned       upd_diag_taken;
  bit                mat_every_other;
  bit                mat_last;

  bit                clear_running;
  gmb_vec_clear_t    clear_command;
  int unsigned       clear_next_row;
  int unsigned       clear_next_diag;
  int unsigned       clear_done_count;
  int unsigned       clear_start_cycle;
  int unsigned       clear_cycles;
  bit                mat_off;
  int unsigned       ctl_coef_taken_cycle;
  int unsigned       ctl_diag_taken_cycle;
  int unsigned       coef_answer_cycles;
  int unsigned       diag_answer_cycles;
  bit                clear_start_pending;
  gmb_vec_clear_t    clear_start_command;

  logic              mat_pipe_valid       [      2];
  int unsigned       mat_pipe_row         [      2];
  logic              dmat_pipe_valid      [      2];
  int unsigned       dmat_pipe_row        [      2];

  function automatic void fail(input string text);
    error_count++;
    $error("%s coef store: %s (cycle %0d)", UPSTREAM ? "upstream" : "downstream", text, cycle);
  endfunction

  function automatic int hot_index(input int unsigned row);
    for (int index = 0; index < HotRows; index++) begin
      if (hot_row[index] == row) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Specification arithmetic
  function automatic logic signed [15:0] sat16(input longint value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return 16'(value);
  endfunction

  function automatic logic signed [31:0] sat32(input longint value);
    if (value > 64'sd2147483647) return 32'sd2147483647;
    if (value < -64'sd2147483648) return 32'h80000000;
    return 32'(value);
  endfunction

  function automatic coef_row_t coef_apply(input coef_row_t row, input gmb_vec_coef_req_t req);
    coef_row_t result;
    result = row;
    for (int term = 0; term < VecTerms; term++) begin
      gmb_vec_delta_t    delta;
      logic signed [15:0] re;
      logic signed [15:0] im;
      delta = req.data[term];
      re    = row[32*term+:16];
      im    = row[32*term+16+:16];
      if (req.term_en[term]) begin
        case (req.op)
          COEF_OP_WRITE: begin
            re = delta.re[15:0];
            im = delta.im[15:0];
          end
          COEF_OP_SUB: begin
            re = sat16(longint'(re) - longint'(delta.re));
            im = sat16(longint'(im) - longint'(delta.im));
          end
          COEF_OP_CLEAR: begin
            re = '0;
            im = '0;
          end
          default: ;
        endcase
      end
      result[32*term+:32] = {im, re};
    end
    return result;
  endfunction

  function automatic longint round_div(input longint u, input longint q);
    longint magnitude;
    magnitude = (u < 0) ? -u : u;
    magnitude = (2 * magnitude + q) / (2 * q);
    return (u < 0) ? -magnitude : magnitude;
  endfunction

  function automatic gmb_vec_diag_row_t with_recip(input logic signed [31:0] re,
                                                   input logic signed [31:0] im);
    gmb_vec_diag_row_t row;
    longint a, b, m, an, bn, q;
    int n, s;
    row      = '0;
    row.d_re = re;
    row.d_im = im;
    if (re == 0 && im == 0) begin
      return row;
    end
    a = re;
    b = im;
    m = (a < 0 ? -a : a);
    if ((b < 0 ? -b : b) > m) m = (b < 0 ? -b : b);
    n = 0;
    while ((64'sd1 <<< n) <= m) n++;
    s = n - 15;
    an = (s >= 0) ? (a >>> s) : (a <<< -s);
    bn = (s >= 0) ? (b >>> s) : (b <<< -s);
    q = an * an + bn * bn;
    row.r_valid = 1'b1;
    row.r_exp   = 6'(28 + s);
    row.r_re    = 16'(round_div(an * (64'sd1 <<< 28), q));
    row.r_im    = 16'(round_div(-bn * (64'sd1 <<< 28), q));
    return row;
  endfunction

  function automatic gmb_vec_diag_row_t diag_apply(input gmb_vec_diag_row_t row,
                                                   input gmb_vec_diag_req_t req);
    case (req.op)
      DIAG_OP_WRITE: return with_recip(req.re[31:0], req.im[31:0]);
      DIAG_OP_ADD:
      return with_recip(
          sat32(longint'(row.d_re) + longint'(req.re)), sat32(longint'(row.d_im) + longint'(req.im))
      );
      DIAG_OP_CLEAR: return with_recip('0, '0);
      default: return row;
    endcase
  endfunction

  function automatic logic [VecTerms-1:0] clear_terms(input gmb_vec_clear_t command,
                                                      input int unsigned row);
    logic [VecTerms-1:0] terms;
    int unsigned line;
    line = row % VecLines;
    for (int term = 0; term < VecTerms; term++) begin
      int unsigned column;
      column = (term < line) ? term : term + 1;
      terms[term] = command.all || command.lines[line] || command.lines[column];
    end
    return terms;
  endfunction

  function automatic bit clear_diag(input gmb_vec_clear_t command, input int unsigned row);
    return UPSTREAM && (command.all || command.lines[row%VecLines]);
  endfunction

  // Model updates in acceptance order
  function automatic void coef_accept(input gmb_vec_coef_req_t req, input bit from_ctl,
                                      input int unsigned start, input int source);
    int index;
    coef_expect_t expect_item;
    index = hot_index(req.row);
    if (index < 0) begin
      fail($sformatf("request on row %0d outside the test rows", req.row));
      return;
    end
    if (coef_last_taken[index] != 0 && cycle - coef_last_taken[index] <= CoefMeetWindow) begin
      coef_meetings[source]++;
    end
    coef_last_taken[index] = cycle;
    if (req.op != COEF_OP_READ) begin
      coef_model[index] = coef_apply(coef_model[index], req);
      coef_versions[index].push_back(coef_model[index]);
    end
    if (from_ctl) begin
      expect_item.row   = coef_model[index];
      expect_item.start = start;
      ctl_coef_expect.push_back(expect_item);
    end
  endfunction

  function automatic void diag_accept(input gmb_vec_diag_req_t req, input bit from_ctl,
                                      input bit from_upd, input int unsigned start);
    int index;
    diag_expect_t expect_item;
    index = hot_index(req.row);
    if (index < 0) begin
      fail($sformatf("diagonal request on row %0d outside the test rows", req.row));
      return;
    end
    if (diag_last_taken[index] != 0 && cycle - diag_last_taken[index] <= DiagMeetWindow) begin
      diag_meetings[from_ctl?0 : from_upd?1 : 2]++;
    end
    diag_last_taken[index] = cycle;
    if (req.op != DIAG_OP_READ) begin
      diag_model[index] = diag_apply(diag_model[index], req);
      diag_versions[index].push_back(diag_model[index]);
    end
    expect_item.row   = diag_model[index];
    expect_item.start = start;
    if (from_ctl) ctl_diag_expect.push_back(expect_item);
    if (from_upd) upd_diag_expect.push_back(expect_item);
  endfunction

  // Stimulus values
  function automatic logic signed [VecDeltaWidth-1:0] random_delta();
    case ($urandom_range(
        0, 5
    ))
      0: return 18'sh1FFFF;
      1: return -18'sh20000;
      2: return VecDeltaWidth'($signed($urandom_range(0, 255)) - 128);
      default: return VecDeltaWidth'($urandom());
    endcase
  endfunction

  function automatic logic signed [VecDiagDeltaWidth-1:0] random_diag_value();
    case ($urandom_range(
        0, 7
    ))
      0: return 34'sh1FFFFFFFF;
      1: return -34'sh200000000;
      2: return '0;
      3: return VecDiagDeltaWidth'($signed($urandom_range(0, 63)) - 32);
      4: return VecDiagDeltaWidth'(1) <<< $urandom_range(0, 31);
      5: return VecDiagDeltaWidth'(32'h80000000);
      default: return VecDiagDeltaWidth'({$urandom(), $urandom()});
    endcase
  endfunction

  function automatic gmb_vec_coef_req_t random_coef_req(input gmb_vec_coef_op_e op,
                                                        input int unsigned row);
    gmb_vec_coef_req_t req;
    req.op = op;
    req.row = VecRowAddrWidth'(row);
    req.term_en = VecTerms'($urandom_range(0, 7));
    for (int term = 0; term < VecTerms; term++) begin
      gmb_vec_delta_t delta;
      delta.re = random_delta();
      delta.im = random_delta();
      req.data[term] = delta;
    end
    return req;
  endfunction

  function automatic gmb_vec_diag_req_t random_diag_req(input gmb_vec_diag_op_e op,
                                                        input int unsigned row);
    gmb_vec_diag_req_t req;
    req.op  = op;
    req.row = VecRowAddrWidth'(row);
    req.re  = random_diag_value();
    req.im  = random_diag_value();
    return req;
  endfunction

  // Rows just ahead of a running clear are picked more often, so that
  // the clear meets window and update requests on its rows
  function automatic int unsigned random_hot_row();
    int unsigned near[$];
    if (clear_running && $urandom_range(0, 9) < 7) begin
      for (int index = 0; index < HotRows; index++) begin
        if (hot_row[index] >= clear_next_row && hot_row[index] < clear_next_row + 6) begin
          near.push_back(hot_row[index]);
        end
      end
      if (near.size() != 0) begin
        return near[$urandom_range(0, near.size()-1)];
      end
    end
    return hot_row[$urandom_range(0, HotRows-1)];
  endfunction

  // Clear walk, checked row by row against the command
  function automatic int unsigned next_coef_clear_row(input int unsigned row);
    while (row < VecRows && clear_terms(clear_command, row) == '0) row++;
    return row;
  endfunction

  function automatic int unsigned next_diag_clear_row(input int unsigned row);
    while (row < VecRows && !clear_diag(clear_command, row)) row++;
    return row;
  endfunction

  function automatic void reset_history(input bit known);
    for (int index = 0; index < HotRows; index++) begin
      coef_versions[index].delete();
      diag_versions[index].delete();
      coef_seen[index] = 0;
      diag_seen[index] = 0;
      if (known) begin
        coef_versions[index].push_back(coef_model[index]);
        diag_versions[index].push_back(diag_model[index]);
      end
    end
  endfunction

  // Clocked monitor, reference and drivers
  always @(posedge clk) begin
    int index;

    cycle++;

    // Matrix reads, data exactly two cycles after the request
    if (mat_pipe_valid[1] && mat_check_on) begin
      index = hot_index(mat_pipe_row[1]);
      check_count++;
      if (index < 0) begin
        if (coef_mat_rd_data !== '0) begin
          fail($sformatf(
               "matrix read of untouched row %0d gave %h", mat_pipe_row[1], coef_mat_rd_data));
        end
      end else if (hot_check_on) begin
        int found;
        found = -1;
        for (
            int version = int'(coef_seen[index]); version < coef_versions[index].size(); version++
        ) begin
          if (found < 0 && coef_versions[index][version] === coef_mat_rd_data) begin
            found = version;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "matrix read of row %0d gave %h, no state of the row since the last read",
               mat_pipe_row[1],
               coef_mat_rd_data
               ));
        end else begin
          coef_seen[index] = found;
        end
      end
    end
    if (UPSTREAM && dmat_pipe_valid[1] && mat_check_on) begin
      index = hot_index(dmat_pipe_row[1]);
      check_count++;
      if (index < 0) begin
        if (diag_mat_rd_data !== '0) begin
          fail($sformatf(
               "direct-path read of untouched row %0d gave %h", dmat_pipe_row[1], diag_mat_rd_data
               ));
        end
      end else if (hot_check_on) begin
        int found;
        found = -1;
        for (
            int version = int'(diag_seen[index]); version < diag_versions[index].size(); version++
        ) begin
          if (found < 0 && diag_versions[index][version] === diag_mat_rd_data) begin
            found = version;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "direct-path read of row %0d gave %h, no state since the last read",
               dmat_pipe_row[1],
               diag_mat_rd_data
               ));
        end else begin
          diag_seen[index] = found;
        end
      end
    end
    // A reset drops the reads in flight
    mat_pipe_valid[1]  = rst_n && mat_pipe_valid[0];
    mat_pipe_row[1]    = mat_pipe_row[0];
    mat_pipe_valid[0]  = rst_n && mat_coef_rd_valid;
    mat_pipe_row[0]    = mat_coef_rd_row;
    dmat_pipe_valid[1] = rst_n && dmat_pipe_valid[0];
    dmat_pipe_row[1]   = dmat_pipe_row[0];
    dmat_pipe_valid[0] = rst_n && mat_diag_rd_valid;
    dmat_pipe_row[0]   = mat_diag_rd_row;

    // Nothing is taken or answered in reset, once a clock edge has passed in it
    if (!rst_n && cycle > 1) begin
      if (coef_ctl_req_ready || coef_upd_req_ready || diag_ctl_req_ready || diag_upd_req_ready
          || coef_ctl_rsp_valid || diag_ctl_rsp_valid || diag_upd_rsp_valid
          || coef_ctl_clear_done || coef_ctl_clear_busy != '0) begin
        fail("a port was active in reset");
      end
    end

    // Acceptances in port priority order, then the clears
    if (rst_n) begin
      if (ctl_coef_req_valid && coef_ctl_req_ready) begin
        coef_accept(ctl_coef_req, 1'b1, ctl_coef_start, 0);
        ctl_coef_taken_cycle = cycle;
      end
      if (upd_coef_req_valid && coef_upd_req_ready) begin
        coef_accept(upd_coef_req, 1'b0, 0, 1);
        upd_coef_taken++;
      end
      if (probe_coef_clear) begin
        gmb_vec_coef_req_t req;
        check_count++;
        if (!clear_running || probe_coef_clear_row != clear_next_row) begin
          fail($sformatf(
               "clear took row %0d, expected row %0d", probe_coef_clear_row, clear_next_row));
        end else if (probe_coef_clear_terms != clear_terms(clear_command, clear_next_row)) begin
          fail($sformatf("clear of row %0d took terms %b", clear_next_row, probe_coef_clear_terms));
        end
        clear_next_row = next_coef_clear_row(clear_next_row + 1);
        if (hot_index(probe_coef_clear_row) >= 0) begin
          req         = '0;
          req.op      = COEF_OP_CLEAR;
          req.row     = probe_coef_clear_row;
          req.term_en = clear_terms(clear_command, probe_coef_clear_row);
          coef_accept(req, 1'b0, 0, 2);
        end
      end
      if (ctl_diag_req_valid && diag_ctl_req_ready) begin
        diag_accept(ctl_diag_req, 1'b1, 1'b0, ctl_diag_start);
        ctl_diag_taken_cycle = cycle;
      end
      if (upd_diag_req_valid && diag_upd_req_ready) begin
        diag_accept(upd_diag_req, 1'b0, 1'b1, upd_diag_start);
        upd_diag_taken++;
      end
      if (probe_diag_clear) begin
        gmb_vec_diag_req_t req;
        check_count++;
        if (!clear_running || probe_diag_clear_row != clear_next_diag) begin
          fail($sformatf(
               "clear took D of row %0d, expected row %0d", probe_diag_clear_row, clear_next_diag));
        end
        clear_next_diag = next_diag_clear_row(clear_next_diag + 1);
        if (hot_index(probe_diag_clear_row) >= 0) begin
          req     = '0;
          req.op  = DIAG_OP_CLEAR;
          req.row = probe_diag_clear_row;
          diag_accept(req, 1'b0, 1'b0, 0);
        end
      end

      // Answers, in acceptance order per port
      if (coef_ctl_rsp_valid) begin
        check_count++;
        if (ctl_coef_expect.size() == 0) begin
          fail("coefficient answer without a request");
        end else begin
          coef_expect_t expect_item;
          expect_item = ctl_coef_expect.pop_front();
          coef_answer_cycles = cycle - ctl_coef_taken_cycle;
          if (hot_check_on && coef_ctl_rsp_row !== expect_item.row) begin
            fail($sformatf("coefficient answer %h, expected %h", coef_ctl_rsp_row, expect_item.row
                 ));
          end
          if (cycle - expect_item.start > apb_latency_max) begin
            apb_latency_max = cycle - expect_item.start;
          end
          if (cycle - expect_item.start > ApbBound) begin
            fail($sformatf("coefficient window took %0d cycles", cycle - expect_item.start));
          end
        end
      end
      if (diag_ctl_rsp_valid) begin
        check_count++;
        if (ctl_diag_expect.size() == 0) begin
          fail("direct-path answer without a request");
        end else begin
          diag_expect_t expect_item;
          expect_item = ctl_diag_expect.pop_front();
          diag_answer_cycles = cycle - ctl_diag_taken_cycle;
          if (hot_check_on && diag_ctl_rsp_row !== expect_item.row) begin
            fail($sformatf("direct-path answer %h, expected %h", diag_ctl_rsp_row, expect_item.row
                 ));
          end
          if (cycle - expect_item.start > apb_latency_max) begin
            apb_latency_max = cycle - expect_item.start;
          end
          if (cycle - expect_item.start > ApbBound) begin
            fail($sformatf("direct-path window took %0d cycles", cycle - expect_item.start));
          end
        end
      end
      if (diag_upd_rsp_valid) begin
        check_count++;
        if (upd_diag_expect.size() == 0) begin
          fail("update answer without a request");
        end else begin
          diag_expect_t expect_item;
          expect_item = upd_diag_expect.pop_front();
          if (hot_check_on && diag_upd_rsp_row !== expect_item.row) begin
            fail($sformatf("update answer %h, expected %h", diag_upd_rsp_row, expect_item.row));
          end
        end
      end

      // Clear status
      if (clear_running) begin
        check_count++;
        if (coef_ctl_clear_done) begin
          clear_running = 1'b0;
          clear_cycles  = cycle - clear_start_cycle;
          clear_done_count++;
          if (coef_ctl_clear_busy != '0) begin
            fail("clear still busy at its end");
          end
          if (clear_next_row != VecRows || clear_next_diag != VecRows) begin
            fail($sformatf("clear ended at row %0d and D row %0d", clear_next_row, clear_next_diag
                 ));
          end
        end else if (cycle != clear_start_cycle + 1 && coef_ctl_clear_busy
                     != (clear_command.all ? 4'hF : clear_command.lines)) begin
          fail($sformatf("clear busy %b during a clear", coef_ctl_clear_busy));
        end
      end else if (coef_ctl_clear_done || coef_ctl_clear_busy != '0) begin
        fail("clear status without a clear");
      end
    end

    // Drivers: a request holds while it is not taken
    if (!ctl_coef_req_valid || coef_ctl_req_ready) begin
      ctl_coef_req_valid <= 1'b0;
      if (random_on && ctl_coef_todo.size() == 0 && $urandom_range(0, 99) < 6) begin
        coef_item_t item;
        item.req =
            random_coef_req($urandom_range(0, 1) ? COEF_OP_WRITE : COEF_OP_READ, random_hot_row());
        item.req.term_en = VecTerms'(1) << $urandom_range(0, VecTerms - 1);
        ctl_coef_todo.push_back(item);
      end
      if (ctl_coef_todo.size() != 0) begin
        coef_item_t item;
        item = ctl_coef_todo.pop_front();
        ctl_coef_req_valid <= 1'b1;
        ctl_coef_req <= item.req;
        ctl_coef_start <= cycle;
      end
    end
    if (!upd_coef_req_valid || coef_upd_req_ready) begin
      upd_coef_req_valid <= 1'b0;
      if (stream_on) begin
        upd_coef_req_valid <= 1'b1;
        upd_coef_req <= random_coef_req(COEF_OP_SUB, hot_row[stream_index%HotRows]);
        stream_index++;
      end else if (random_on && $urandom_range(0, 99) < 30) begin
        upd_coef_req_valid <= 1'b1;
        upd_coef_req <= random_coef_req(COEF_OP_SUB, random_hot_row());
      end
    end
    if (!ctl_diag_req_valid || diag_ctl_req_ready) begin
      ctl_diag_req_valid <= 1'b0;
      // Window requests on the row the update stream sent last, so that each
      // one waits for that row's trip through a full list
      if (UPSTREAM && chase_on && ctl_diag_todo.size() == 0 && ctl_diag_expect.size() == 0) begin
        diag_item_t item;
        item.req = random_diag_req(DIAG_OP_WRITE, hot_row[(diag_stream_index+HotRows-1)%HotRows]);
        ctl_diag_todo.push_back(item);
      end
      if (chase_on && ctl_coef_todo.size() == 0 && ctl_coef_expect.size() == 0) begin
        coef_item_t item;
        item.req = random_coef_req(COEF_OP_WRITE, hot_row[(stream_index+HotRows-1)%HotRows]);
        ctl_coef_todo.push_back(item);
      end
      if (UPSTREAM && random_on && ctl_diag_todo.size() == 0 && $urandom_range(0, 99) < 4) begin
        diag_item_t item;
        item.req =
            random_diag_req($urandom_range(0, 1) ? DIAG_OP_WRITE : DIAG_OP_READ, random_hot_row());
        ctl_diag_todo.push_back(item);
      end
      if (UPSTREAM && ctl_diag_todo.size() != 0) begin
        diag_item_t item;
        item = ctl_diag_todo.pop_front();
        ctl_diag_req_valid <= 1'b1;
        ctl_diag_req <= item.req;
        ctl_diag_start <= cycle;
      end
    end
    if (!upd_diag_req_valid || diag_upd_req_ready) begin
      upd_diag_req_valid <= 1'b0;
      if (UPSTREAM && stream_on) begin
        upd_diag_req_valid <= 1'b1;
        upd_diag_req <= random_diag_req(DIAG_OP_ADD, hot_row[diag_stream_index%HotRows]);
        diag_stream_index++;
      end else if (UPSTREAM && random_on && $urandom_range(0, 99) < 25) begin
        upd_diag_req_valid <= 1'b1;
        upd_diag_req <= random_diag_req(
            $urandom_range(0, 3) == 0 ? DIAG_OP_READ : DIAG_OP_ADD, random_hot_row()
        );
      end
    end

    // Matrix reads, at most one every two cycles
    mat_coef_rd_valid <= 1'b0;
    mat_diag_rd_valid <= 1'b0;
    if (!mat_off && !mat_last && (mat_every_other || $urandom_range(0, 99) < 80)) begin
      mat_coef_rd_valid <= 1'b1;
      mat_coef_rd_row <= ($urandom_range(
          0, 9
      ) < 7) ? VecRowAddrWidth'(random_hot_row()) : VecRowAddrWidth'($urandom());
      mat_diag_rd_valid <= UPSTREAM;
      mat_diag_rd_row <= ($urandom_range(
          0, 9
      ) < 7) ? VecRowAddrWidth'(random_hot_row()) : VecRowAddrWidth'($urandom());
      mat_last = 1'b1;
    end else begin
      mat_last = 1'b0;
    end

    // Clear command
    ctl_coef_clear_valid <= 1'b0;
    if (clear_start_pending && rst_n) begin
      clear_start_pending = 1'b0;
      ctl_coef_clear_valid <= 1'b1;
      ctl_coef_clear <= clear_start_command;
    end
    if (rst_n && ctl_coef_clear_valid) begin
      clear_running     = 1'b1;
      clear_command     = ctl_coef_clear;
      clear_start_cycle = cycle;
      clear_next_row    = next_coef_clear_row(0);
      clear_next_diag   = UPSTREAM ? next_diag_clear_row(0) : VecRows;
    end
  end

  // Sequence steps
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic start_clear(input gmb_vec_clear_t command);
    @(negedge clk);
    clear_start_command = command;
    clear_start_pending = 1'b1;
    wait_cycles(2);
  endtask

  task automatic wait_clear_end();
    while (clear_running || clear_start_pending) wait_cycles(1);
  endtask

  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    while ((ctl_coef_todo.size() != 0 || ctl_diag_todo.size() != 0 || ctl_coef_req_valid
            || upd_coef_req_valid || ctl_diag_req_valid || upd_diag_req_valid
            || ctl_coef_expect.size() != 0 || ctl_diag_expect.size() != 0
            || upd_diag_expect.size() != 0) && guard < 2000) begin
      wait_cycles(1);
      guard++;
    end
    if (guard >= 2000) fail("requests left unanswered");
    wait_cycles(40);
  endtask

  // Every test row gets a known value by whole-row writes
  task automatic load_rows();
    for (int index = 0; index < HotRows; index++) begin
      coef_item_t coef_item;
      diag_item_t diag_item;
      coef_item.req = random_coef_req(COEF_OP_WRITE, hot_row[index]);
      coef_item.req.term_en = '1;
      coef_item.start = 0;
      ctl_coef_todo.push_back(coef_item);
      if (UPSTREAM) begin
        diag_item.req   = random_diag_req(DIAG_OP_WRITE, hot_row[index]);
        diag_item.start = 0;
        ctl_diag_todo.push_back(diag_item);
      end
    end
    wait_quiet();
  endtask

  task automatic read_back();
    for (int index = 0; index < HotRows; index++) begin
      coef_item_t coef_item;
      diag_item_t diag_item;
      coef_item.req = random_coef_req(COEF_OP_READ, hot_row[index]);
      ctl_coef_todo.push_back(coef_item);
      if (UPSTREAM) begin
        diag_item.req = random_diag_req(DIAG_OP_READ, hot_row[index]);
        ctl_diag_todo.push_back(diag_item);
      end
    end
    wait_quiet();
  endtask

  task automatic random_traffic(input int unsigned cycles);
    random_on = 1'b1;
    wait_cycles(cycles);
    random_on = 1'b0;
    wait_quiet();
  endtask

  task automatic measure_rate();
    int unsigned coef_before;
    int unsigned diag_before;
    mat_every_other = 1'b1;
    stream_on = 1'b1;
    wait_cycles(200);
    coef_before = upd_coef_taken;
    diag_before = upd_diag_taken;
    wait_cycles(RateWindow);
    check_count++;
    $display("%s coef store: %0d coefficient and %0d direct-path changes in %0d cycles",
             UPSTREAM ? "upstream" : "downstream", upd_coef_taken - coef_before,
             upd_diag_taken - diag_before, RateWindow);
    if ((upd_coef_taken - coef_before) * 4 < RateWindow - 16) begin
      fail("coefficient changes slower than one every four cycles");
    end
    if (UPSTREAM && (upd_diag_taken - diag_before) * 4 < RateWindow - 16) begin
      fail("direct-path changes slower than one every four cycles");
    end
    stream_on = 1'b0;
    mat_every_other = 1'b0;
    wait_quiet();

    // Rate with the matrix idle, for the unit document
    mat_off   = 1'b1;
    stream_on = 1'b1;
    wait_cycles(200);
    coef_before = upd_coef_taken;
    diag_before = upd_diag_taken;
    wait_cycles(RateWindow);
    $display(
        "%s coef store: %0d coefficient and %0d direct-path changes in %0d cycles, matrix idle",
        UPSTREAM ? "upstream" : "downstream", upd_coef_taken - coef_before,
        upd_diag_taken - diag_before, RateWindow);
    stream_on = 1'b0;
    mat_off   = 1'b0;
    wait_quiet();

    // Window requests against a saturating update stream
    mat_every_other = 1'b1;
    stream_on = 1'b1;
    chase_on = 1'b1;
    wait_cycles(RateWindow);
    chase_on = 1'b0;
    stream_on = 1'b0;
    mat_every_other = 1'b0;
    wait_quiet();
  endtask

  // Figures for the unit document: one window access on an idle store
  task automatic measure_latency(input bit matrix_off);
    coef_item_t coef_item;
    diag_item_t diag_item;
    mat_off = matrix_off;
    wait_cycles(10);
    for (int op = 0; op < 2; op++) begin
      coef_item.req = random_coef_req(op ? COEF_OP_WRITE : COEF_OP_READ, hot_row[0]);
      ctl_coef_todo.push_back(coef_item);
      wait_quiet();
      $display("%s coef store: window %s answered %0d cycles after it was taken%s",
               UPSTREAM ? "upstream" : "downstream", op ? "WRITE" : "READ", coef_answer_cycles,
               matrix_off ? "" : ", matrix reading");
      if (UPSTREAM) begin
        diag_item.req = random_diag_req(op ? DIAG_OP_WRITE : DIAG_OP_READ, hot_row[0]);
        ctl_diag_todo.push_back(diag_item);
        wait_quiet();
        $display("%s coef store: direct-path %s answered %0d cycles after it was taken%s",
                 UPSTREAM ? "upstream" : "downstream", op ? "WRITE" : "READ", diag_answer_cycles,
                 matrix_off ? "" : ", matrix reading");
      end
    end
    mat_off = 1'b0;
  endtask

  initial begin
    gmb_vec_clear_t command;

    void'($urandom(SEED));
    done = 1'b0;
    error_count = 0;
    check_count = 0;
    cycle = 0;
    rst_n = 1'b0;
    mat_check_on = 1'b0;
    hot_check_on = 1'b0;
    random_on = 1'b0;
    stream_on = 1'b0;
    chase_on = 1'b0;
    coef_last_taken = '{default: 0};
    diag_last_taken = '{default: 0};
    coef_meetings = '{default: 0};
    diag_meetings = '{default: 0};
    stream_index = 0;
    diag_stream_index = 0;
    mat_every_other = 1'b0;
    mat_off = 1'b0;
    mat_last = 1'b0;
    clear_cycles = 0;
    coef_answer_cycles = 0;
    diag_answer_cycles = 0;
    clear_running = 1'b0;
    clear_start_pending = 1'b0;
    clear_done_count = 0;
    apb_latency_max = 0;
    upd_coef_taken = 0;
    upd_diag_taken = 0;
    mat_pipe_valid = '{default: 1'b0};
    dmat_pipe_valid = '{default: 1'b0};
    ctl_coef_req_valid = 1'b0;
    upd_coef_req_valid = 1'b0;
    ctl_diag_req_valid = 1'b0;
    upd_diag_req_valid = 1'b0;
    mat_coef_rd_valid = 1'b0;
    mat_diag_rd_valid = 1'b0;
    ctl_coef_clear_valid = 1'b0;
    ctl_coef_req = '0;
    upd_coef_req = '0;
    ctl_diag_req = '0;
    upd_diag_req = '0;
    mat_coef_rd_row = '0;
    mat_diag_rd_row = '0;
    ctl_coef_clear = '0;

    // Test rows at both ends of the walk and one in the middle
    for (int index = 0; index < HotRows; index++) begin
      hot_row[index] = HotToneList[index/VecLines] * VecLines + index % VecLines;
    end

    // A whole clear gives every row a known value
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    command = '0;
    command.all = 1'b1;
    start_clear(command);
    wait_clear_end();
    $display("%s coef store: whole clear took %0d cycles with random matrix reads",
             UPSTREAM ? "upstream" : "downstream", clear_cycles);
    for (int index = 0; index < HotRows; index++) begin
      coef_model[index] = '0;
      diag_model[index] = with_recip('0, '0);
    end
    reset_history(1'b1);
    mat_check_on = 1'b1;
    hot_check_on = 1'b1;
    wait_cycles(10);

    // Known rows, then random meetings without and with clears
    load_rows();
    measure_latency(1'b1);
    measure_latency(1'b0);
    random_traffic(4000);
    read_back();
    for (int round = 0; round < 3; round++) begin
      command = '0;
      command.lines = gmb_vec_mask_t'(1 << $urandom_range(0, VecLines - 1));
      if (round == 1) command.lines = gmb_vec_mask_t'($urandom_range(1, 15));
      if (round == 2) command.all = 1'b1;
      load_rows();
      random_on = 1'b1;
      start_clear(command);
      while (clear_running) wait_cycles(1);
      random_on = 1'b0;
      wait_quiet();
      read_back();
      check_count++;
      if (clear_done_count != round + 2) fail("clear done count");
    end

    // Rate with the matrix reading every other cycle
    measure_rate();
    read_back();

    // Reset in mid-traffic and mid-clear, then a request in the first cycle
    // the store can take one
    load_rows();
    random_on = 1'b1;
    command = '0;
    command.lines = 4'b0101;
    start_clear(command);
    wait_cycles(TrafficCycles / 10);
    hot_check_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    random_on = 1'b0;
    clear_running = 1'b0;
    ctl_coef_todo.delete();
    ctl_diag_todo.delete();
    begin
      coef_item_t coef_item;
      coef_item.req = random_coef_req(COEF_OP_READ, hot_row[0]);
      ctl_coef_todo.push_back(coef_item);
    end
    wait_cycles(3);
    ctl_coef_expect.delete();
    ctl_diag_expect.delete();
    upd_diag_expect.delete();
    rst_n = 1'b1;
    #1;
    check_count++;
    if (!ctl_coef_req_valid || coef_ctl_req_ready)
      fail("request taken in the cycle the reset ended");
    wait_cycles(1);
    check_count++;
    if (!coef_ctl_req_ready) fail("request refused after reset");
    wait_quiet();

    // Rows are rewritten whole before checks resume, because a change in
    // flight at the reset may or may not have landed.
    load_rows();
    reset_history(1'b1);
    hot_check_on = 1'b1;
    random_traffic(4000);
    read_back();

    // A clear after the reset runs to its end
    command = '0;
    command.lines = 4'b1000;
    start_clear(command);
    random_on = 1'b1;
    while (clear_running) wait_cycles(1);
    random_on = 1'b0;
    wait_quiet();
    read_back();

    $display("%s coef store: longest window access %0d cycles",
             UPSTREAM ? "upstream" : "downstream", apb_latency_max);

    // Requests must have met on their rows from every source
    $display(
        "%s coef store: close meetings window %0d update %0d clear %0d, direct-path %0d %0d %0d",
        UPSTREAM ? "upstream" : "downstream", coef_meetings[0], coef_meetings[1], coef_meetings[2],
        diag_meetings[0], diag_meetings[1], diag_meetings[2]);
    for (int source = 0; source < 3; source++) begin
      check_count++;
      if (coef_meetings[source] == 0 || (UPSTREAM && diag_meetings[source] == 0)) begin
        fail($sformatf("no close meeting of source %0d", source));
      end
    end
    done = 1'b1;
  end

endmodule
