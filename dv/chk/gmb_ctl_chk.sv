// Checker for gmb_ctl

module gmb_ctl_chk
  import gmb_pkg::*;
  import gmb_ctl_pkg::ctl_line_view_t;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    input logic [ApbAddrWidth-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [ApbDataWidth-1:0] prdata,
    input logic                    pready,
    input logic                    pslverr,

    input gmb_line_cfg_t   [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,
    input logic            [NUM_LINES-1:0] teq_ctl_bank_done,
    input logic            [NUM_LINES-1:0] teq_ctl_line_busy,
    input ctl_line_view_t  [NUM_LINES-1:0] line_view,
    input logic            [NUM_LINES-1:0] buf_ctl_ref_pending,
    input logic            [NUM_LINES-1:0] feq_ctl_load_bank,
    input logic            [NUM_LINES-1:0] feq_ctl_load_armed,

    input gmb_tbl_req_t ctl_tbl_req,
    input logic         ctl_teq_tbl_valid,
    input logic         teq_ctl_tbl_ack,
    input logic         ctl_ref_tbl_valid,
    input logic         ref_ctl_tbl_ack,
    input logic         ctl_fcoef_tbl_valid,
    input logic         fcoef_ctl_tbl_ack,
    input logic         ctl_fload_tbl_valid,
    input logic         fload_ctl_tbl_ack,
    input logic         ctl_fgain_tbl_valid,
    input logic         fgain_ctl_tbl_ack,
    input logic         ctl_trk_tbl_valid,
    input logic         trk_ctl_tbl_ack,

    input logic [NUM_LINES-1:0] trk_ctl_slip,
    input logic [NUM_LINES-1:0] trk_ctl_stuff,

    input logic rec_feq_valid,
    input logic irq,

    input logic [NUM_LINES-1:0][VcxoWidth-1:0] vcxo_word,

    input gmb_slv_pkg::gmb_slv_job_t [NUM_LINES-1:0] line_slv_job
);

  localparam int unsigned TableCount = 6;
  localparam int unsigned TrkTable = 5;
  localparam int unsigned ApbWaitMax = 20;
  localparam int unsigned TeqHoldWaitMax = 40;
  localparam int unsigned TeqBankBit = 5;
  localparam int unsigned LoadBankBit = LOG2N_MAX - 4;
  localparam logic [ApbAddrWidth-1:0] GlobalBase = 21'h10_0000;
  localparam int unsigned RegPageBits = 8;
  localparam int unsigned LineRegionBits = 18;

  logic            [TableCount-1:0] tbl_valid;
  logic            [TableCount-1:0] tbl_ack;
  logic                             tbl_any_valid;
  logic                             tbl_checked_valid;
  logic                             apb_setup;
  logic                             apb_access;
  logic                             apb_done;
  logic                             register_page;
  logic                             issued_q;
  logic            [ NUM_LINES-1:0] bank_outstanding_q;
  logic            [ NUM_LINES-1:0] cmd_pulse;
  logic            [ NUM_LINES-1:0] cmd_from_write;
  logic            [ NUM_LINES-1:0] sequencer_switch;
  logic                             write_done_q;
  logic            [ NUM_LINES-1:0] trk_slip_q;
  logic            [ NUM_LINES-1:0] trk_stuff_q;
  logic            [ NUM_LINES-1:0] track_q;
  logic                             teq_write_illegal;
  logic                             fload_write_illegal;
  logic                             fcoef_write_illegal;
  logic                             ref_write_illegal;
  gmb_line_cfg_t                    req_cfg;
  gmb_frm_status_t                  req_status;
  logic                             req_ref_pending;
  logic                             req_load_bank;
  logic                             req_load_armed;
  logic                             teq_bank_setup;
  logic                             sequencer_config;
  logic            [ NUM_LINES-1:0] seq_ref_q;
  logic            [ NUM_LINES-1:0] seq_arm_q;

  assign tbl_valid = {
    ctl_trk_tbl_valid,
    ctl_fgain_tbl_valid,
    ctl_fload_tbl_valid,
    ctl_fcoef_tbl_valid,
    ctl_ref_tbl_valid,
    ctl_teq_tbl_valid
  };
  assign tbl_ack = {
    trk_ctl_tbl_ack,
    fgain_ctl_tbl_ack,
    fload_ctl_tbl_ack,
    fcoef_ctl_tbl_ack,
    ref_ctl_tbl_ack,
    teq_ctl_tbl_ack
  };
  assign tbl_any_valid = |tbl_valid;

  // The tracker judges its own words, so a refused access of its window has
  // already been forwarded
  assign tbl_checked_valid = |(tbl_valid & ~(TableCount'(1) << TrkTable));

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign apb_done = apb_access && pready;
  assign register_page = (paddr >= GlobalBase) ||
      ((paddr[LineRegionBits-1:0] >> RegPageBits) == '0);

  // TEQ bank windows of a line, 0x400 to 0x4FF
  assign teq_bank_setup = apb_setup && pwrite && (paddr < GlobalBase) &&
      (paddr[LineRegionBits-1:RegPageBits] == (LineRegionBits - RegPageBits)'(4));


  // The sequencer changes FRAME and CTRL.ADAPT itself, also beside a refused
  // write
  always_comb begin
    sequencer_config = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (line_view[line].tseq_cmd.frame_load || line_view[line].tseq_cmd.adapt_set) begin
        sequencer_config = 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB responses
  a_pready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready);

  a_pready_in_access :
  assert property (pready |-> apb_access);

  a_pslverr_with_pready :
  assert property (pslverr |-> apb_done);

  a_response_known :
  assert property (apb_done |-> !$isunknown({pslverr, prdata}));

  a_setup_then_access :
  assert property (apb_setup |=> apb_access);

  a_access_stable :
  assert property (apb_access && !pready |=> apb_access && $stable({paddr, pwrite, pwdata, pstrb}));

  a_register_first_cycle :
  assert property (apb_setup && register_page |=> pready);

  a_bounded_wait :
  assert property (apb_setup && !teq_bank_setup |-> ##[1:ApbWaitMax] pready);

  a_teq_write_wait :
  assert property (teq_bank_setup |-> ##[1:TeqHoldWaitMax] pready);

  // Table handshakes
  a_one_table :
  assert property ($onehot0(tbl_valid));

  a_ack_only_when_requested :
  assert property ((tbl_ack & ~tbl_valid) == '0);

  a_valid_held :
  assert property (tbl_any_valid && ((tbl_ack & tbl_valid) == '0) |=> $stable(
      tbl_valid
  ) && $stable(
      ctl_tbl_req
  ));

  a_one_ack :
  assert property ((tbl_ack & tbl_valid) != '0 |=> !tbl_any_valid && (tbl_ack == '0));

  a_ack_in_time :
  assert property ($rose(tbl_any_valid) |-> ##[0:TableAckCyclesMax] ((tbl_ack & tbl_valid) != '0));

  a_table_during_transfer :
  assert property (tbl_any_valid |-> apb_access);

  a_request_known :
  assert property (tbl_any_valid |-> !$isunknown(ctl_tbl_req));

  // Refused transfers never reach a unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else if (apb_done) begin
      issued_q <= 1'b0;
    end else if (tbl_checked_valid) begin
      issued_q <= 1'b1;
    end
  end

  a_refused_not_forwarded :
  assert property (apb_done && pslverr |-> !issued_q && !tbl_checked_valid);

  a_refused_no_command :
  assert property (apb_done && pslverr |=> cmd_from_write == '0);

  // Sources of a command pulse, one cycle back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_done_q <= 1'b0;
      trk_slip_q   <= '0;
      trk_stuff_q  <= '0;
      track_q      <= '0;
      seq_ref_q    <= '0;
      seq_arm_q    <= '0;
    end else begin
      write_done_q <= apb_done && pwrite && !pslverr;
      trk_slip_q   <= trk_ctl_slip;
      trk_stuff_q  <= trk_ctl_stuff;
      for (int line = 0; line < NUM_LINES; line++) begin
        track_q[line]   <= ctl_line_cfg[line].track;
        seq_ref_q[line] <= line_view[line].tseq_cmd.ref_send;
        seq_arm_q[line] <= line_view[line].tseq_cmd.load_arm;
      end
    end
  end

  a_refused_keeps_config :
  assert property (apb_done && pslverr && pwrite && !sequencer_config |=> $stable(ctl_line_cfg));

  // Table writes against the state of the line
  always_comb begin
    req_cfg         = '0;
    req_status      = '0;
    req_ref_pending = 1'b0;
    req_load_bank   = 1'b0;
    req_load_armed  = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (ctl_tbl_req.line == LineWidth'(line)) begin
        req_cfg         = ctl_line_cfg[line];
        req_status      = tim_ctl_status[line];
        req_ref_pending = buf_ctl_ref_pending[line];
        req_load_bank   = feq_ctl_load_bank[line];
        req_load_armed  = feq_ctl_load_armed[line];
      end
    end
  end

  always_comb begin
    teq_write_illegal = req_status.bank_pending ||
        (req_cfg.enable && (ctl_tbl_req.entry[TeqBankBit] == req_status.active_bank));
    for (int line = 0; line < NUM_LINES; line++) begin
      if ((ctl_tbl_req.line == LineWidth'(line)) && bank_outstanding_q[line]) begin
        teq_write_illegal = 1'b1;
      end
    end
  end

  assign fload_write_illegal = (ctl_tbl_req.entry[LoadBankBit] == req_load_bank) ?
      req_cfg.enable : req_load_armed;
  assign fcoef_write_illegal = req_cfg.adapt;
  assign ref_write_illegal = req_ref_pending;

  a_teq_write_legal :
  assert property ($rose(ctl_teq_tbl_valid) && ctl_tbl_req.write |-> !teq_write_illegal);

  a_fload_write_legal :
  assert property ($rose(ctl_fload_tbl_valid) && ctl_tbl_req.write |-> !fload_write_illegal);

  a_fcoef_write_legal :
  assert property ($rose(ctl_fcoef_tbl_valid) && ctl_tbl_req.write |-> !fcoef_write_illegal);

  a_ref_write_legal :
  assert property ($rose(ctl_ref_tbl_valid) && ctl_tbl_req.write |-> !ref_write_illegal);

  // A bank write of a disabled line waits for the line's samples to leave
  // the TEQ
  a_teq_write_after_drain :
  assert property ($rose(
      ctl_teq_tbl_valid
  ) && ctl_tbl_req.write && !req_cfg.enable |-> !teq_ctl_line_busy[ctl_tbl_req.line]);

  c_teq_write_held :
  cover property (teq_bank_setup ##1 !pready [* 25]);

  // Job fields that a refused write must keep
  gmb_slv_pkg::gmb_slv_job_t [NUM_LINES-1:0] job_settings;

  // Command pulses legal when issued
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    gmb_line_cmd_t   cmd;
    gmb_frm_status_t status;

    assign cmd = ctl_line_cmd[line];
    assign status = tim_ctl_status[line];
    assign cmd_pulse[line] = cmd.slip || cmd.stuff || cmd.bank_switch || cmd.offset_load ||
        cmd.ref_send || cmd.load_swap_arm || cmd.soft_reset;

    // Slips and stuffs may also come from the tracker, and a bank switch
    // together with an offset from the training sequencer, even beside a
    // refused write. Only the rest of the pulse needs an accepted write.
    assign sequencer_switch[line] = cmd.bank_switch && cmd.offset_load;
    assign cmd_from_write[line] = ((cmd.bank_switch || cmd.offset_load) && !sequencer_switch[line]) ||
        (cmd.ref_send && !seq_ref_q[line]) || (cmd.load_swap_arm && !seq_arm_q[line]) ||
        cmd.soft_reset ||
        (cmd.slip && !trk_slip_q[line]) || (cmd.stuff && !trk_stuff_q[line]);

    // A switch is outstanding from its pulse until the TEQ reports it. A soft
    // reset ends it here, which can only make the checks below weaker.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_outstanding_q[line] <= 1'b0;
      end else if (cmd.bank_switch) begin
        bank_outstanding_q[line] <= 1'b1;
      end else if (cmd.soft_reset || teq_ctl_bank_done[line]) begin
        bank_outstanding_q[line] <= 1'b0;
      end
    end

    a_soft_reset_alone :
    assert property (cmd.soft_reset |-> !(cmd.slip || cmd.stuff || cmd.bank_switch ||
                                          cmd.offset_load || cmd.ref_send || cmd.load_swap_arm));

    a_slip_or_stuff :
    assert property (!(cmd.slip && cmd.stuff));

    a_slip_legal :
    assert property (cmd.slip || cmd.stuff |-> !status.slip_pending && !status.stuff_pending);

    a_bank_switch_legal :
    assert property (cmd.bank_switch |-> !status.bank_pending && !bank_outstanding_q[line]);

    a_offset_legal :
    assert property (cmd.offset_load |-> !status.offset_pending);

    a_ref_send_legal :
    assert property (cmd.ref_send |-> !buf_ctl_ref_pending[line]);

    a_load_swap_legal :
    assert property (cmd.load_swap_arm |-> !feq_ctl_load_armed[line]);

    // The generation follows the line, the rest is firmware's. Keep this copy
    // indexed by line and out of the block, because Verilator 5.052 gives every
    // line's $stable of a block-local variable the one $past register of line 0.
    always_comb begin
      job_settings[line]     = line_slv_job[line];
      job_settings[line].gen = '0;
    end

    a_refused_keeps_job :
    assert property (apb_done && pslverr && pwrite |=> $stable(job_settings[line]));

    // The tracker's words keep coming while its line tracks
    a_refused_keeps_vcxo :
    assert property (apb_done && pslverr && pwrite && !ctl_line_cfg[line].track |=> $stable(
        vcxo_word[line]
    ));

    a_pulse_one_cycle :
    assert property (cmd_pulse[line] |=> !cmd_pulse[line]);

    // No APB write gives BANK_SWITCH and OFFSET in one pulse, because they are
    // separate registers, so that pair can only be the sequencer's.
    a_pulse_after_write :
    assert property (cmd_from_write[line] |-> write_done_q);

    a_tracker_owns_moves :
    assert property (track_q[line] |-> (!cmd.slip || trk_slip_q[line]) &&
                                       (!cmd.stuff || trk_stuff_q[line]));

    c_tracker_move :
    cover property (track_q[line] && (cmd.slip || cmd.stuff));

    // Solver and sequencer starts, judged on the state of the access cycle
    localparam logic [ApbAddrWidth-1:0] LineBase = ApbAddrWidth'(line) << LineRegionBits;

    ctl_line_view_t       view;
    logic                 reg_write;
    logic           [7:0] reg_offset;
    logic           [2:0] first_step;
    logic           [2:0] last_step;
    logic                 start_blocked;
    logic           [7:0] seq_pulses;

    assign view = line_view[line];
    assign reg_write = apb_done && pwrite &&
        (paddr[ApbAddrWidth-1:LineRegionBits] == LineBase[ApbAddrWidth-1:LineRegionBits]) &&
        (paddr[LineRegionBits-1:RegPageBits] == '0);
    assign reg_offset = paddr[7:0];
    assign first_step = (pwdata[6:4] == 3'd0) ? 3'd1 : pwdata[6:4];
    assign last_step = (pwdata[10:8] == 3'd0) ? 3'd4 : pwdata[10:8];
    assign start_blocked = view.tseq_busy || view.slv_busy || view.bank_pending ||
        view.offset_pending || view.cor_busy || !view.enable || (first_step > last_step) ||
        ((first_step <= 3'd5) && (last_step >= 3'd5) && (view.train_busy || view.epower_busy)) ||
        ((first_step <= 3'd6) && (last_step >= 3'd6) &&
         (view.ref_pending || ((first_step == 3'd6) && !view.train_averaged))) ||
        ((last_step >= 3'd5) && view.frame_pending) ||
        ((last_step == 3'd7) && ((view.data_swap && view.load_armed) || view.data_frame_same));

    a_slv_start_refused :
    assert property (reg_write && (reg_offset == 8'h90) && pwdata[0] &&
                     (view.slv_busy || view.tseq_busy || view.bank_pending || view.cor_busy) |->
                     pslverr);

    a_tseq_start_refused :
    assert property (reg_write && (reg_offset == 8'hB4) && pwdata[0] && start_blocked |-> pslverr);

    a_tseq_start_taken :
    assert property (reg_write && (reg_offset == 8'hB4) && pwdata[0] && !start_blocked &&
                     (pstrb == 4'hF) |-> !pslverr ##1 view.tseq_busy);

    // Firmware keeps out of what a running sequence does
    a_tseq_holds_firmware :
    assert property (reg_write && view.tseq_busy &&
                     ((reg_offset inside {8'h0C, 8'h58, 8'h80, 8'h84, 8'h88, 8'h8C, 8'hB0, 8'hBC}) ||
                      ((reg_offset == 8'h90) && pwdata[0]) ||
                      ((reg_offset == 8'h04) && !pwdata[0] && pwdata[3])) |-> pslverr);

    a_tseq_late_holds_firmware :
    assert property (reg_write && view.tseq_late &&
                     ((reg_offset inside {8'h08, 8'h1C, 8'h68}) ||
                      ((reg_offset == 8'h04) && !pwdata[0] && (pwdata[6:4] != '0))) |-> pslverr);

    // Sequencer commands, one at a time and each legal when issued
    assign seq_pulses = {
      view.tseq_cmd.cor_start,
      view.tseq_cmd.job_start,
      view.tseq_cmd.bank_switch,
      view.tseq_cmd.train_start,
      view.tseq_cmd.ref_send,
      view.tseq_cmd.frame_load,
      view.tseq_cmd.load_arm,
      view.tseq_cmd.adapt_set
    };

    a_seq_command_while_busy :
    assert property (seq_pulses != '0 |-> view.tseq_busy && $onehot(seq_pulses));

    a_seq_train_legal :
    assert property (view.tseq_cmd.train_start |-> !view.train_busy && !view.epower_busy);

    a_seq_ref_legal :
    assert property (view.tseq_cmd.ref_send |-> !view.ref_pending && view.train_averaged);

    a_seq_frame_legal :
    assert property (view.tseq_cmd.frame_load |-> !view.frame_pending && !view.data_frame_same);

    a_seq_arm_legal :
    assert property (view.tseq_cmd.load_arm |-> !view.load_armed);

    a_seq_ends_on_disable :
    assert property ($fell(ctl_line_cfg[line].enable) |-> !view.tseq_busy);

    c_seq_data_step :
    cover property (view.tseq_cmd.frame_load);

    c_seq_start_refused :
    cover property (reg_write && (reg_offset == 8'hB4) && pwdata[0] && pslverr);

    c_sequencer_switch :
    cover property (sequencer_switch[line]);
  end

  // Outputs out of reset
  a_outputs_known :
  assert property (!$isunknown({irq, rec_feq_valid, tbl_valid, ctl_line_cmd}));

  c_table_wait :
  cover property (tbl_any_valid ##1 tbl_any_valid ##1 tbl_any_valid);

  c_refused_write :
  cover property (apb_done && pwrite && pslverr);

endmodule

bind gmb_ctl gmb_ctl_chk #(
    .NUM_LINES(NUM_LINES),
    .LOG2N_MAX(LOG2N_MAX)
) u_gmb_ctl_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .paddr              (paddr),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .ctl_line_cfg       (ctl_line_cfg),
    .ctl_line_cmd       (ctl_line_cmd),
    .tim_ctl_status     (tim_ctl_status),
    .teq_ctl_bank_done  (teq_ctl_bank_done),
    .teq_ctl_line_busy  (teq_ctl_line_busy),
    .line_view          (line_view),
    .buf_ctl_ref_pending(buf_ctl_ref_pending),
    .feq_ctl_load_bank  (feq_ctl_load_bank),
    .feq_ctl_load_armed (feq_ctl_load_armed),
    .ctl_tbl_req        (ctl_tbl_req),
    .ctl_teq_tbl_valid  (ctl_teq_tbl_valid),
    .teq_ctl_tbl_ack    (teq_ctl_tbl_ack),
    .ctl_ref_tbl_valid  (ctl_ref_tbl_valid),
    .ref_ctl_tbl_ack    (ref_ctl_tbl_ack),
    .ctl_fcoef_tbl_valid(ctl_fcoef_tbl_valid),
    .fcoef_ctl_tbl_ack  (fcoef_ctl_tbl_ack),
    .ctl_fload_tbl_valid(ctl_fload_tbl_valid),
    .fload_ctl_tbl_ack  (fload_ctl_tbl_ack),
    .ctl_fgain_tbl_valid(ctl_fgain_tbl_valid),
    .fgain_ctl_tbl_ack  (fgain_ctl_tbl_ack),
    .ctl_trk_tbl_valid  (ctl_trk_tbl_valid),
    .trk_ctl_tbl_ack    (trk_ctl_tbl_ack),
    .trk_ctl_slip       (trk_ctl_slip),
    .trk_ctl_stuff      (trk_ctl_stuff),
    .rec_feq_valid      (rec_feq_valid),
    .irq                (irq),
    .vcxo_word          (vcxo_word),
    .line_slv_job       (line_slv_job)
);
