// Proof harness for the APB slave of the control unit

module gmb_ctl_apb_formal
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
  import gmb_slv_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 9,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter bit          HOLD_WAIT        = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [ApbAddrWidth-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [             2:0] pprot,

    input gmb_frm_status_t [NUM_LINES-1:0]               tim_ctl_status,
    input gmb_frm_event_t  [NUM_LINES-1:0]               tim_ctl_event,
    input logic            [NUM_LINES-1:0]               teq_ctl_bank_done,
    input logic            [NUM_LINES-1:0]               teq_ctl_line_busy,
    input gmb_frm_event_t  [NUM_LINES-1:0]               buf_ctl_event,
    input logic            [NUM_LINES-1:0]               buf_ctl_ref_pending,
    input logic            [NUM_LINES-1:0][SeqWidth-1:0] buf_ctl_ref_count,

    input logic                           buf_ctl_commit_valid,
    input logic           [LineWidth-1:0] buf_ctl_commit_line,
    input gmb_sym_tag_t                   buf_ctl_commit_tag,
    input gmb_feq_event_t                 feq_ctl_event,
    input logic           [NUM_LINES-1:0] feq_ctl_load_swapped,
    input logic           [NUM_LINES-1:0] feq_ctl_load_bank,
    input logic           [NUM_LINES-1:0] feq_ctl_load_armed,
    input logic                           afe_ctl_overrun,

    input gmb_feq_line_status_t [NUM_LINES-1:0] feq_ctl_status,
    input gmb_feq_line_event_t  [NUM_LINES-1:0] feq_ctl_line_event,

    input logic [NUM_LINES-1:0] cor_ctl_busy,
    input logic [NUM_LINES-1:0] cor_ctl_done,
    input logic [NUM_LINES-1:0] cor_ctl_saturated,

    input logic            slv_ctl_job_ready,
    input logic            slv_ctl_job_refused,
    input logic            slv_ctl_done,
    input gmb_slv_result_t slv_ctl_result,

    input logic [NUM_LINES-1:0]                 trk_ctl_slip,
    input logic [NUM_LINES-1:0]                 trk_ctl_stuff,
    input logic [NUM_LINES-1:0][SlopeWidth-1:0] trk_ctl_slope,
    input logic [NUM_LINES-1:0][ VcxoWidth-1:0] trk_ctl_vcxo_word,
    input logic [NUM_LINES-1:0]                 trk_ctl_vcxo_update,
    input logic [NUM_LINES-1:0]                 trk_ctl_lock,
    input logic [NUM_LINES-1:0][  SeqWidth-1:0] trk_ctl_lock_seq,
    input logic [NUM_LINES-1:0]                 trk_ctl_lock_lost,

    input logic         [TableCount-1:0] unit_ack,
    input gmb_tbl_rsp_t [TableCount-1:0] unit_rsp
);

  localparam int unsigned ApbWaitMax = 20;
  localparam int unsigned TeqHoldWaitMax = 40;
  localparam int unsigned DrainMax = 19;
  localparam int unsigned WaitWidth = HOLD_WAIT ? 6 : 5;
  localparam int unsigned AckWaitWidth = 5;
  localparam int unsigned LineRegionBits = 18;
  localparam int unsigned RegPageBits = 8;

  logic              [ApbDataWidth-1:0]                prdata;
  logic                                                pready;
  logic                                                pslverr;
  gmb_line_cfg_t     [   NUM_LINES-1:0]                ctl_line_cfg;
  gmb_line_cmd_t     [   NUM_LINES-1:0]                ctl_line_cmd;
  gmb_feq_line_cfg_t [   NUM_LINES-1:0]                ctl_feq_cfg;
  gmb_feq_line_cmd_t [   NUM_LINES-1:0]                ctl_feq_cmd;
  gmb_cor_cfg_t      [   NUM_LINES-1:0]                ctl_cor_cfg;
  logic              [   NUM_LINES-1:0]                ctl_cor_start;
  logic                                                ctl_slv_job_valid;
  gmb_slv_job_t                                        ctl_slv_job;
  logic                                                rec_feq_valid;
  gmb_timing_rec_t                                     rec_feq_rec;
  gmb_tbl_req_t                                        ctl_tbl_req;
  logic              [  TableCount-1:0]                unit_valid;
  logic              [   NUM_LINES-1:0][VcxoWidth-1:0] vcxo_word;
  logic              [   NUM_LINES-1:0]                vcxo_update;
  logic                                                irq;

  gmb_ctl #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .ctl_line_cfg        (ctl_line_cfg),
      .ctl_line_cmd        (ctl_line_cmd),
      .tim_ctl_status      (tim_ctl_status),
      .tim_ctl_event       (tim_ctl_event),
      .teq_ctl_bank_done   (teq_ctl_bank_done),
      .teq_ctl_line_busy   (teq_ctl_line_busy),
      .buf_ctl_event       (buf_ctl_event),
      .buf_ctl_ref_pending (buf_ctl_ref_pending),
      .buf_ctl_ref_count   (buf_ctl_ref_count),
      .buf_ctl_commit_valid(buf_ctl_commit_valid),
      .buf_ctl_commit_line (buf_ctl_commit_line),
      .buf_ctl_commit_tag  (buf_ctl_commit_tag),
      .rec_feq_valid       (rec_feq_valid),
      .rec_feq_rec         (rec_feq_rec),
      .feq_ctl_event       (feq_ctl_event),
      .feq_ctl_load_swapped(feq_ctl_load_swapped),
      .feq_ctl_load_bank   (feq_ctl_load_bank),
      .feq_ctl_load_armed  (feq_ctl_load_armed),
      .ctl_feq_cfg         (ctl_feq_cfg),
      .ctl_feq_cmd         (ctl_feq_cmd),
      .feq_ctl_status      (feq_ctl_status),
      .feq_ctl_line_event  (feq_ctl_line_event),
      .afe_ctl_overrun     (afe_ctl_overrun),
      .ctl_cor_cfg         (ctl_cor_cfg),
      .ctl_cor_start       (ctl_cor_start),
      .cor_ctl_busy        (cor_ctl_busy),
      .cor_ctl_done        (cor_ctl_done),
      .cor_ctl_saturated   (cor_ctl_saturated),
      .ctl_slv_job_valid   (ctl_slv_job_valid),
      .slv_ctl_job_ready   (slv_ctl_job_ready),
      .ctl_slv_job         (ctl_slv_job),
      .slv_ctl_job_refused (slv_ctl_job_refused),
      .slv_ctl_done        (slv_ctl_done),
      .slv_ctl_result      (slv_ctl_result),
      .ctl_tbl_req         (ctl_tbl_req),
      .ctl_teq_tbl_valid   (unit_valid[0]),
      .teq_ctl_tbl_ack     (unit_ack[0]),
      .teq_ctl_tbl_rsp     (unit_rsp[0]),
      .ctl_ref_tbl_valid   (unit_valid[1]),
      .ref_ctl_tbl_ack     (unit_ack[1]),
      .ref_ctl_tbl_rsp     (unit_rsp[1]),
      .ctl_fcoef_tbl_valid (unit_valid[2]),
      .fcoef_ctl_tbl_ack   (unit_ack[2]),
      .fcoef_ctl_tbl_rsp   (unit_rsp[2]),
      .ctl_fload_tbl_valid (unit_valid[3]),
      .fload_ctl_tbl_ack   (unit_ack[3]),
      .fload_ctl_tbl_rsp   (unit_rsp[3]),
      .ctl_fgain_tbl_valid (unit_valid[4]),
      .fgain_ctl_tbl_ack   (unit_ack[4]),
      .fgain_ctl_tbl_rsp   (unit_rsp[4]),
      .ctl_facc_tbl_valid  (unit_valid[5]),
      .facc_ctl_tbl_ack    (unit_ack[5]),
      .facc_ctl_tbl_rsp    (unit_rsp[5]),
      .ctl_cor_tbl_valid   (unit_valid[6]),
      .cor_ctl_tbl_ack     (unit_ack[6]),
      .cor_ctl_tbl_rsp     (unit_rsp[6]),
      .ctl_trk_tbl_valid   (unit_valid[7]),
      .trk_ctl_tbl_ack     (unit_ack[7]),
      .trk_ctl_tbl_rsp     (unit_rsp[7]),
      .trk_ctl_slip        (trk_ctl_slip),
      .trk_ctl_stuff       (trk_ctl_stuff),
      .trk_ctl_slope       (trk_ctl_slope),
      .trk_ctl_vcxo_word   (trk_ctl_vcxo_word),
      .trk_ctl_vcxo_update (trk_ctl_vcxo_update),
      .trk_ctl_lock        (trk_ctl_lock),
      .trk_ctl_lock_seq    (trk_ctl_lock_seq),
      .trk_ctl_lock_lost   (trk_ctl_lock_lost),
      .vcxo_word           (vcxo_word),
      .vcxo_update         (vcxo_update),
      .irq                 (irq)
  );

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // APB master
  // A transfer starts out of reset with a setup phase, then holds its access
  // phase and its address, direction, data and strobes until PREADY.
  logic                    in_access_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic                    pwrite_q;
  logic [ApbDataWidth-1:0] pwdata_q;
  logic [             3:0] pstrb_q;
  logic                    setup;
  logic                    access;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_access_q <= 1'b0;
    end else if (setup) begin
      in_access_q <= 1'b1;
    end else if (access && pready) begin
      in_access_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      paddr_q  <= paddr;
      pwrite_q <= pwrite;
      pwdata_q <= pwdata;
      pstrb_q  <= pstrb;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!psel);
    end
    if (in_access_q) begin
      assume (access && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q &&
              pstrb == pstrb_q);
    end else begin
      assume (!penable);
    end
  end

  // Table units
  // Each acknowledges a request of its own once, within the specification's
  // limit.
  logic [TableCount-1:0][AckWaitWidth-1:0] ack_wait_q;

  for (genvar unit = 0; unit < TableCount; unit++) begin : g_unit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_wait_q[unit] <= '0;
      end else if (!unit_valid[unit] || unit_ack[unit]) begin
        ack_wait_q[unit] <= '0;
      end else begin
        ack_wait_q[unit] <= ack_wait_q[unit] + 1'b1;
      end
    end

    always_comb begin
      if (unit_ack[unit]) begin
        assume (unit_valid[unit]);
      end
      if (unit_valid[unit] && ack_wait_q[unit] >= AckWaitWidth'(TableAckCyclesMax)) begin
        assume (unit_ack[unit]);
      end
    end
  end

  // Tracker
  always_comb begin
    assume ((trk_ctl_slip & trk_ctl_stuff) == '0);
  end

  // TEQ
  // The timing stage forwards a beat only for a line enabled in that cycle,
  // and the TEQ shows it as busy two cycles later. A disabled line takes no
  // new beats, so its samples leave the TEQ within the pipeline's latency.
  logic [NUM_LINES-1:0][4:0] drain_q;
  logic [NUM_LINES-1:0]      busy_q;
  logic [NUM_LINES-1:0]      enable_q;
  logic [NUM_LINES-1:0]      enable_q2;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q[line]   <= '0;
        busy_q[line]    <= 1'b0;
        enable_q[line]  <= 1'b0;
        enable_q2[line] <= 1'b0;
      end else begin
        busy_q[line]    <= teq_ctl_line_busy[line];
        enable_q[line]  <= ctl_line_cfg[line].enable;
        enable_q2[line] <= enable_q[line];
        if (teq_ctl_line_busy[line] && !ctl_line_cfg[line].enable) begin
          drain_q[line] <= drain_q[line] + 1'b1;
        end else begin
          drain_q[line] <= '0;
        end
      end
    end

    always_comb begin
      assume (drain_q[line] < 5'(DrainMax));
      if (teq_ctl_line_busy[line] && !busy_q[line]) begin
        assume (enable_q2[line]);
      end
    end
  end

  // Solver
  // A refusal names the job taken in its cycle, and a done ends a job that the
  // solver holds for the line of the result.
  logic [NUM_LINES-1:0] solver_holds_q;
  logic                 job_taken;
  logic                 done_line_held;

  assign job_taken = ctl_slv_job_valid && slv_ctl_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solver_holds_q <= '0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (job_taken && !slv_ctl_job_refused && (32'(ctl_slv_job.line) == line)) begin
          solver_holds_q[line] <= 1'b1;
        end else if (slv_ctl_done && (32'(slv_ctl_result.line) == line)) begin
          solver_holds_q[line] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    done_line_held = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (32'(slv_ctl_result.line) == line) begin
        done_line_held = solver_holds_q[line];
      end
    end
  end

  always_comb begin
    if (slv_ctl_job_refused) begin
      assume (job_taken);
    end
    if (slv_ctl_done) begin
      assume (done_line_held);
    end
  end

  // Solver job registers and training sequencer of each line
  // The job's generation follows the framer's status, so it is masked out of
  // the configuration that a refused write must keep.
  gmb_slv_job_t   [NUM_LINES-1:0]                  job_cfg;
  logic           [NUM_LINES-1:0][OffsetWidth-1:0] seq_adjust;
  logic           [NUM_LINES-1:0]                  seq_busy;
  ctl_tseq_cmd_t  [NUM_LINES-1:0]                  seq_cmd;
  ctl_line_view_t [NUM_LINES-1:0]                  view;
  logic           [NUM_LINES-1:0]                  job_offered;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_state
    always_comb begin
      job_cfg[line]     = u_ctl.line_slv_job[line];
      job_cfg[line].gen = '0;
    end

    assign view[line]        = u_ctl.line_view[line];
    assign seq_adjust[line]  = u_ctl.g_line[line].u_line.u_seq.adjust_q;
    assign seq_busy[line]    = view[line].tseq_busy;
    assign seq_cmd[line]     = view[line].tseq_cmd;
    assign job_offered[line] = u_ctl.line_slv_job_valid[line];
  end

  // Transfer bookkeeping
  logic              [WaitWidth-1:0]                  wait_q;
  logic                                               forwarded_q;
  logic                                               unit_error_q;
  logic                                               refused_write;
  logic                                               seq_config;
  logic                                               teq_bank_access;
  logic                                               refused_write_q;
  gmb_line_cfg_t     [NUM_LINES-1:0]                  cfg_q;
  gmb_feq_line_cfg_t [NUM_LINES-1:0]                  feq_cfg_q;
  gmb_cor_cfg_t      [NUM_LINES-1:0]                  cor_cfg_q;
  logic              [NUM_LINES-1:0][  VcxoWidth-1:0] vcxo_q;
  logic              [NUM_LINES-1:0]                  trk_vcxo_q;
  logic              [NUM_LINES-1:0]                  trk_slip_q;
  logic              [NUM_LINES-1:0]                  trk_stuff_q;
  logic              [NUM_LINES-1:0]                  vcxo_kept;
  gmb_slv_job_t      [NUM_LINES-1:0]                  job_cfg_q;
  logic              [NUM_LINES-1:0][OffsetWidth-1:0] seq_adjust_q;
  logic              [NUM_LINES-1:0]                  seq_busy_q;
  ctl_tseq_cmd_t     [NUM_LINES-1:0]                  seq_cmd_q;
  logic              [NUM_LINES-1:0]                  job_offered_q;

  assign refused_write = access && pready && pslverr && pwrite;
  assign teq_bank_access = pwrite && (paddr[ApbAddrWidth-1:LineRegionBits] < 3'(NUM_LINES)) &&
      (paddr[LineRegionBits-1:RegPageBits] == 10'd4);

  // Command pulses, without the fields that travel with them
  // A slip or stuff that the tracker asked for a cycle earlier may sit beside
  // a refused write, and so may any command that the line's sequencer issued.
  // None of them counts as the write's command. A new job offer or a
  // sequencer leaving idle does.
  logic [NUM_LINES-1:0] command_pulse;
  logic                 seq_config_q;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_pulse
    assign command_pulse[line] = ctl_line_cmd[line].soft_reset ||
        (ctl_line_cmd[line].slip && !trk_slip_q[line]) ||
        (ctl_line_cmd[line].stuff && !trk_stuff_q[line]) ||
        (ctl_line_cmd[line].bank_switch && !seq_cmd_q[line].bank_switch) ||
        (ctl_line_cmd[line].offset_load && !seq_cmd_q[line].bank_switch) ||
        (ctl_line_cmd[line].ref_send && !seq_cmd_q[line].ref_send) ||
        (ctl_line_cmd[line].load_swap_arm && !seq_cmd_q[line].load_arm) ||
        (ctl_feq_cmd[line].train_start && !seq_cmd_q[line].train_start) ||
        ctl_feq_cmd[line].epower_start ||
        (ctl_cor_start[line] && !seq_cmd_q[line].cor_start) ||
        (job_offered[line] && !job_offered_q[line] && !seq_cmd_q[line].job_start) ||
        (seq_busy[line] && !seq_busy_q[line]);

    assign vcxo_kept[line] = trk_vcxo_q[line] || vcxo_word[line] == vcxo_q[line];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q       <= '0;
      forwarded_q  <= 1'b0;
      unit_error_q <= 1'b0;
    end else if (setup) begin
      wait_q       <= '0;
      forwarded_q  <= 1'b0;
      unit_error_q <= 1'b0;
    end else if (in_access_q) begin
      if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      if (unit_valid != '0) begin
        forwarded_q <= 1'b1;
      end
      for (int unit = 0; unit < TableCount; unit++) begin
        if (unit_ack[unit] && unit_rsp[unit].err) begin
          unit_error_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_write_q <= 1'b0;
    end else begin
      refused_write_q <= refused_write;
    end
  end

  // The sequencer writes FRAME, CTRL.ADAPT and FEQ_TRAIN.EPOCH itself
  always_comb begin
    seq_config = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (seq_cmd[line].frame_load || seq_cmd[line].adapt_set || seq_cmd[line].train_start ||
          seq_cmd[line].load_arm) begin
        seq_config = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    seq_config_q  <= seq_config;
    cfg_q         <= ctl_line_cfg;
    feq_cfg_q     <= ctl_feq_cfg;
    cor_cfg_q     <= ctl_cor_cfg;
    vcxo_q        <= vcxo_word;
    job_cfg_q     <= job_cfg;
    seq_adjust_q  <= seq_adjust;
    seq_busy_q    <= seq_busy;
    seq_cmd_q     <= seq_cmd;
    job_offered_q <= job_offered;
    trk_slip_q    <= trk_ctl_slip;
    trk_stuff_q   <= trk_ctl_stuff;
    for (int line = 0; line < NUM_LINES; line++) begin
      trk_vcxo_q[line] <= trk_ctl_vcxo_update[line] && ctl_line_cfg[line].track;
    end
  end

  // Response only in the access phase
  a_pready_in_access :
  assert property (@(posedge clk) !rst_n || !pready || (access && in_access_q));

  a_pslverr_with_pready :
  assert property (@(posedge clk) !rst_n || !pslverr || pready);

  // PREADY by the twentieth cycle after the setup phase, and by the fortieth
  // for a TEQ bank write. Without HOLD_WAIT a TEQ bank write has no bound here.
  a_bounded_wait :
  assert property (@(posedge clk) !rst_n || !in_access_q || pready ||
      (teq_bank_access && !HOLD_WAIT) ||
      wait_q < WaitWidth'((teq_bank_access ? TeqHoldWaitMax : ApbWaitMax) - 1));

  // A refused write changes nothing: no configuration, solver job register,
  // sequencer setting, VCXO word, command or table write, unless the table
  // unit itself refused it. The tracker may still move the VCXO word of a line
  // that tracks.
  a_refused_keeps_config :
  assert property (@(posedge clk) !rst_n || !refused_write_q || seq_config_q ||
      (ctl_line_cfg == cfg_q && ctl_feq_cfg == feq_cfg_q && ctl_cor_cfg == cor_cfg_q &&
       job_cfg == job_cfg_q && seq_adjust == seq_adjust_q && vcxo_kept == '1));

  a_refused_no_command :
  assert property (@(posedge clk) !rst_n || !refused_write_q || command_pulse == '0);

  a_refused_not_forwarded :
  assert property (@(posedge clk) !rst_n || !refused_write || !forwarded_q || unit_error_q);

  // Refusals of solver starts, sequencer starts and TEQ bank writes, judged on
  // the line's state in the first access cycle, which completes a register
  // access and a refused table write
  logic first_access;
  logic teq_valid_q;

  assign first_access = access && in_access_q && (wait_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      teq_valid_q <= 1'b0;
    end else begin
      teq_valid_q <= unit_valid[0];
    end
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_refusal
    logic       line_hit;
    logic       reg_write;
    logic [7:0] reg_offset;
    logic [2:0] first_step;
    logic [2:0] last_step;
    logic       start_blocked;
    logic       teq_write;
    logic       teq_bank;
    logic       teq_refusal;
    logic       start_taken_q;

    assign line_hit = (paddr[ApbAddrWidth-1:LineRegionBits] == 3'(line));
    assign reg_write = first_access && pwrite && line_hit &&
        (paddr[LineRegionBits-1:RegPageBits] == '0);
    assign reg_offset = paddr[7:0];
    assign first_step = (pwdata[6:4] == 3'd0) ? 3'd1 : pwdata[6:4];
    assign last_step = (pwdata[10:8] == 3'd0) ? 3'd4 : pwdata[10:8];
    assign start_blocked = view[line].tseq_busy || view[line].slv_busy ||
        view[line].bank_pending || view[line].offset_pending || view[line].cor_busy ||
        !view[line].enable || (first_step > last_step) ||
        ((first_step <= 3'd5) && (last_step >= 3'd5) &&
         (view[line].train_busy || view[line].epower_busy)) ||
        ((first_step <= 3'd6) && (last_step >= 3'd6) &&
         (view[line].ref_pending || ((first_step == 3'd6) && !view[line].train_averaged))) ||
        ((last_step >= 3'd5) && view[line].frame_pending) ||
        ((last_step == 3'd7) &&
         ((view[line].data_swap && view[line].load_armed) || view[line].data_frame_same));

    assign teq_write = first_access && teq_bank_access && line_hit;
    assign teq_bank = paddr[7];
    assign teq_refusal = view[line].bank_pending ||
        (view[line].enable && (teq_bank == tim_ctl_status[line].active_bank)) ||
        ((view[line].slv_busy || view[line].tseq_busy) &&
         (teq_bank != tim_ctl_status[line].active_bank));

    a_slv_start_refused :
    assert property (@(posedge clk) !rst_n || !(reg_write && (reg_offset == 8'h90) && pwdata[0] &&
        (view[line].slv_busy || view[line].tseq_busy || view[line].bank_pending ||
         view[line].cor_busy)) || (pready && pslverr));

    a_tseq_start_refused :
    assert property (@(posedge clk) !rst_n ||
        !(reg_write && (reg_offset == 8'hB4) && pwdata[0] && start_blocked) || (pready && pslverr));

    a_tseq_start_taken :
    assert property (@(posedge clk) !rst_n ||
        !(reg_write && (reg_offset == 8'hB4) && pwdata[0] && !start_blocked && (pstrb == 4'hF)) ||
        (pready && !pslverr));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_taken_q <= 1'b0;
      end else begin
        start_taken_q <= reg_write && (reg_offset == 8'hB4) && pwdata[0] && pready && !pslverr;
      end
    end

    a_tseq_runs_after_start :
    assert property (@(posedge clk) !rst_n || !start_taken_q || view[line].tseq_busy);

    a_tseq_holds_firmware :
    assert property (@(posedge clk) !rst_n || !(reg_write && view[line].tseq_busy &&
        ((reg_offset == 8'h0C) || (reg_offset == 8'h58) || (reg_offset == 8'h80) ||
         (reg_offset == 8'h84) || (reg_offset == 8'h88) || (reg_offset == 8'h8C) ||
         ((reg_offset == 8'h90) && pwdata[0]) || (reg_offset == 8'hB0) || (reg_offset == 8'hBC) ||
         ((reg_offset == 8'h04) && !pwdata[0] && pwdata[3]))) || (pready && pslverr));

    a_tseq_late_holds_firmware :
    assert property (@(posedge clk) !rst_n || !(reg_write && view[line].tseq_late &&
        ((reg_offset == 8'h08) || (reg_offset == 8'h1C) || (reg_offset == 8'h68) ||
         ((reg_offset == 8'h04) && !pwdata[0] && (pwdata[6:4] != '0)))) || (pready && pslverr));

    a_teq_write_refused :
    assert property (@(posedge clk) !rst_n || !(teq_write && teq_refusal) || (pready && pslverr));

    // A bank write of a disabled line reaches the TEQ only once the line's
    // samples have left it
    a_teq_write_after_drain :
    assert property (@(posedge clk) !rst_n ||
        !(unit_valid[0] && !teq_valid_q && ctl_tbl_req.write &&
          (ctl_tbl_req.line == LineWidth'(line)) && !ctl_line_cfg[line].enable) ||
        !teq_ctl_line_busy[line]);
  end

endmodule
