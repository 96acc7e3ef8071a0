// Control unit: APB slave, registers, table windows, interrupts and records
//
// The APB slave decodes each access in its setup phase and hands it to the
// line register blocks, the global block or the table router, which judge it
// against the state of the line and answer in the access phase. Accepted
// commands leave as one-cycle pulses. Timing records are written here for
// every committed data symbol. While a line tracks, its slips, stuffs, record
// slopes and VCXO word come from the pilot tracker instead of the registers.
// Solver jobs of the lines share one job port.

module gmb_ctl
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
  import gmb_slv_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Line configuration and commands
    output gmb_line_cfg_t [NUM_LINES-1:0] ctl_line_cfg,
    output gmb_line_cmd_t [NUM_LINES-1:0] ctl_line_cmd,

    // Framer and TEQ status
    input gmb_frm_status_t [NUM_LINES-1:0]               tim_ctl_status,
    input gmb_frm_event_t  [NUM_LINES-1:0]               tim_ctl_event,
    input logic            [NUM_LINES-1:0]               teq_ctl_bank_done,
    input logic            [NUM_LINES-1:0]               teq_ctl_line_busy,
    input gmb_frm_event_t  [NUM_LINES-1:0]               buf_ctl_event,
    input logic            [NUM_LINES-1:0]               buf_ctl_ref_pending,
    input logic            [NUM_LINES-1:0][SeqWidth-1:0] buf_ctl_ref_count,

    // Commits and timing records
    input  logic                            buf_ctl_commit_valid,
    input  logic            [LineWidth-1:0] buf_ctl_commit_line,
    input  gmb_sym_tag_t                    buf_ctl_commit_tag,
    output logic                            rec_feq_valid,
    output gmb_timing_rec_t                 rec_feq_rec,

    // FEQ status
    input gmb_feq_event_t                 feq_ctl_event,
    input logic           [NUM_LINES-1:0] feq_ctl_load_swapped,
    input logic           [NUM_LINES-1:0] feq_ctl_load_bank,
    input logic           [NUM_LINES-1:0] feq_ctl_load_armed,

    // FEQ adaptation and training
    output gmb_feq_line_cfg_t    [NUM_LINES-1:0] ctl_feq_cfg,
    output gmb_feq_line_cmd_t    [NUM_LINES-1:0] ctl_feq_cmd,
    input  gmb_feq_line_status_t [NUM_LINES-1:0] feq_ctl_status,
    input  gmb_feq_line_event_t  [NUM_LINES-1:0] feq_ctl_line_event,

    input logic afe_ctl_overrun,

    // Correlator and solver
    output gmb_cor_cfg_t [NUM_LINES-1:0] ctl_cor_cfg,
    output logic         [NUM_LINES-1:0] ctl_cor_start,
    input  logic         [NUM_LINES-1:0] cor_ctl_busy,
    input  logic         [NUM_LINES-1:0] cor_ctl_done,
    input  logic         [NUM_LINES-1:0] cor_ctl_saturated,

    // Eigen-solver jobs
    output logic            ctl_slv_job_valid,
    input  logic            slv_ctl_job_ready,
    output gmb_slv_job_t    ctl_slv_job,
    input  logic            slv_ctl_job_refused,
    input  logic            slv_ctl_done,
    input  gmb_slv_result_t slv_ctl_result,

    // Table windows
    output gmb_tbl_req_t ctl_tbl_req,
    output logic         ctl_teq_tbl_valid,
    input  logic         teq_ctl_tbl_ack,
    input  gmb_tbl_rsp_t teq_ctl_tbl_rsp,
    output logic         ctl_ref_tbl_valid,
    input  logic         ref_ctl_tbl_ack,
    input  gmb_tbl_rsp_t ref_ctl_tbl_rsp,
    output logic         ctl_fcoef_tbl_valid,
    input  logic         fcoef_ctl_tbl_ack,
    input  gmb_tbl_rsp_t fcoef_ctl_tbl_rsp,
    output logic         ctl_fload_tbl_valid,
    input  logic         fload_ctl_tbl_ack,
    input  gmb_tbl_rsp_t fload_ctl_tbl_rsp,
    output logic         ctl_fgain_tbl_valid,
    input  logic         fgain_ctl_tbl_ack,
    input  gmb_tbl_rsp_t fgain_ctl_tbl_rsp,
    output logic         ctl_facc_tbl_valid,
    input  logic         facc_ctl_tbl_ack,
    input  gmb_tbl_rsp_t facc_ctl_tbl_rsp,
    output logic         ctl_cor_tbl_valid,
    input  logic         cor_ctl_tbl_ack,
    input  gmb_tbl_rsp_t cor_ctl_tbl_rsp,
    output logic         ctl_trk_tbl_valid,
    input  logic         trk_ctl_tbl_ack,
    input  gmb_tbl_rsp_t trk_ctl_tbl_rsp,

    // Pilot tracker
    input logic [NUM_LINES-1:0]                 trk_ctl_slip,
    input logic [NUM_LINES-1:0]                 trk_ctl_stuff,
    input logic [NUM_LINES-1:0][SlopeWidth-1:0] trk_ctl_slope,
    input logic [NUM_LINES-1:0][ VcxoWidth-1:0] trk_ctl_vcxo_word,
    input logic [NUM_LINES-1:0]                 trk_ctl_vcxo_update,
    input logic [NUM_LINES-1:0]                 trk_ctl_lock,
    input logic [NUM_LINES-1:0][  SeqWidth-1:0] trk_ctl_lock_seq,
    input logic [NUM_LINES-1:0]                 trk_ctl_lock_lost,

    // VCXO
    output logic [NUM_LINES-1:0][VcxoWidth-1:0] vcxo_word,
    output logic [NUM_LINES-1:0]                vcxo_update,

    output logic irq
);

  ctl_reg_access_t                                 apb_reg_access;
  logic            [NUM_LINES-1:0]                 apb_line_reg_valid;
  logic                                            apb_global_reg_valid;
  ctl_tbl_access_t                                 apb_tbl_access;
  logic                                            apb_tbl_valid;
  ctl_reg_rsp_t                                    reg_apb_rsp;
  ctl_reg_rsp_t    [NUM_LINES-1:0]                 line_apb_rsp;
  ctl_reg_rsp_t                                    global_apb_rsp;
  logic                                            tbl_apb_ready;
  ctl_reg_rsp_t                                    tbl_apb_rsp;
  ctl_line_state_t [NUM_LINES-1:0]                 line_tbl_state;
  logic            [NUM_LINES-1:0]                 line_irq_pending;
  logic            [NUM_LINES-1:0][ VcxoWidth-1:0] line_vcxo_word;
  logic            [NUM_LINES-1:0][SlopeWidth-1:0] line_rec_slope;
  logic                                            pprot_unused;
  logic            [NUM_LINES-1:0]                 line_slv_job_valid;
  gmb_slv_job_t    [NUM_LINES-1:0]                 line_slv_job;
  logic            [NUM_LINES-1:0]                 slv_line_job_taken;
  logic            [NUM_LINES-1:0]                 slv_line_job_refused;
  logic            [NUM_LINES-1:0]                 slv_line_done;
  logic            [NUM_LINES-1:0]                 line_locked;

  // Read by the bound checker only
  ctl_line_view_t  [NUM_LINES-1:0]                 line_view;
  logic                                            line_view_unused;

  assign line_view_unused = ^line_view;

  // Protection attributes carry no meaning for this block
  assign pprot_unused = ^pprot;

  gmb_ctl_apb #(
      .NUM_LINES(NUM_LINES),
      .LOG2N_MAX(LOG2N_MAX)
  ) u_apb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .apb_reg_access      (apb_reg_access),
      .apb_line_reg_valid  (apb_line_reg_valid),
      .apb_global_reg_valid(apb_global_reg_valid),
      .reg_apb_rsp         (reg_apb_rsp),
      .apb_tbl_access      (apb_tbl_access),
      .apb_tbl_valid       (apb_tbl_valid),
      .tbl_apb_ready       (tbl_apb_ready),
      .tbl_apb_rsp         (tbl_apb_rsp)
  );

  // Pilot lock seen by the training sequencers
  // The tracker reports lock and its loss as events only, and it restarts a
  // loop without an event on a pilot write, a frame change, a soft reset or a
  // change of ENABLE or TRACK. We clear the flag on each of those too, so it
  // never outlives the loop that set it.
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_lock
    logic                loop_enable;
    logic                loop_enable_q;
    logic                pilot_written;
    logic                lock_clear;
    logic                lock_fresh;
    logic                locked_q;
    logic                guard_q;
    logic [SeqWidth-1:0] floor_q;
    logic [SeqWidth-1:0] floor_age;
    logic [SeqWidth-1:0] lock_age;

    assign loop_enable = ctl_line_cfg[line].enable && ctl_line_cfg[line].track;
    assign pilot_written = ctl_trk_tbl_valid && trk_ctl_tbl_ack && !trk_ctl_tbl_rsp.err &&
        ctl_tbl_req.write && (ctl_tbl_req.line == LineWidth'(line)) &&
        ((ctl_tbl_req.entry == TableAddrWidth'(gmb_trk_pkg::RegPilot0)) ||
         (ctl_tbl_req.entry == TableAddrWidth'(gmb_trk_pkg::RegPilot1)));
    assign lock_clear = trk_ctl_lock_lost[line] || pilot_written ||
        ctl_line_cmd[line].soft_reset || tim_ctl_event[line].frame_applied ||
        (loop_enable != loop_enable_q);

    // Stale lock events
    // After a soft reset or a frame change the tracker can still finish a
    // symbol of the old loop and declare lock with it. Such a symbol comes
    // before the floor, so its lock is dropped until the line has run well
    // past the floor.
    assign floor_age = tim_ctl_status[line].seq - floor_q;
    assign lock_age = trk_ctl_lock_seq[line] - floor_q;
    assign lock_fresh = !guard_q || !lock_age[SeqWidth-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        guard_q <= 1'b0;
        floor_q <= '0;
      end else if (ctl_line_cmd[line].soft_reset) begin
        guard_q <= 1'b1;
        floor_q <= tim_ctl_status[line].seq + 1'b1;
      end else if (tim_ctl_event[line].frame_applied) begin
        guard_q <= 1'b1;
        floor_q <= tim_ctl_status[line].seq;
      end else if (guard_q && !floor_age[SeqWidth-1] &&
                   (floor_age >= SeqWidth'(LockGuardPeriods))) begin
        guard_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loop_enable_q <= 1'b0;
        locked_q      <= 1'b0;
      end else begin
        loop_enable_q <= loop_enable;
        if (lock_clear) begin
          locked_q <= 1'b0;
        end else if (trk_ctl_lock[line] && lock_fresh) begin
          locked_q <= 1'b1;
        end
      end
    end

    // With TRACK clear the lock step passes at once
    assign line_locked[line] = !ctl_line_cfg[line].track || locked_q;
  end

  // Line blocks
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    gmb_ctl_line #(
        .LINE     (line),
        .LOG2N_MAX(LOG2N_MAX)
    ) u_line (
        .clk                 (clk),
        .rst_n               (rst_n),
        .apb_reg_access      (apb_reg_access),
        .apb_line_reg_valid  (apb_line_reg_valid[line]),
        .line_apb_rsp        (line_apb_rsp[line]),
        .tim_ctl_status      (tim_ctl_status[line]),
        .tim_ctl_event       (tim_ctl_event[line]),
        .buf_ctl_event       (buf_ctl_event[line]),
        .teq_ctl_bank_done   (teq_ctl_bank_done[line]),
        .buf_ctl_ref_pending (buf_ctl_ref_pending[line]),
        .buf_ctl_ref_count   (buf_ctl_ref_count[line]),
        .feq_ctl_load_swapped(feq_ctl_load_swapped[line]),
        .feq_ctl_load_bank   (feq_ctl_load_bank[line]),
        .feq_ctl_load_armed  (feq_ctl_load_armed[line]),
        .feq_ctl_status      (feq_ctl_status[line]),
        .feq_ctl_line_event  (feq_ctl_line_event[line]),
        .cor_ctl_busy        (cor_ctl_busy[line]),
        .cor_ctl_done        (cor_ctl_done[line]),
        .cor_ctl_saturated   (cor_ctl_saturated[line]),
        .line_locked         (line_locked[line]),
        .line_slv_job_valid  (line_slv_job_valid[line]),
        .line_slv_job        (line_slv_job[line]),
        .slv_line_job_taken  (slv_line_job_taken[line]),
        .slv_line_job_refused(slv_line_job_refused[line]),
        .slv_line_done       (slv_line_done[line]),
        .slv_ctl_result      (slv_ctl_result),
        .trk_ctl_slip        (trk_ctl_slip[line]),
        .trk_ctl_stuff       (trk_ctl_stuff[line]),
        .trk_ctl_lock        (trk_ctl_lock[line]),
        .trk_ctl_lock_lost   (trk_ctl_lock_lost[line]),
        .ctl_line_cfg        (ctl_line_cfg[line]),
        .ctl_line_cmd        (ctl_line_cmd[line]),
        .ctl_feq_cfg         (ctl_feq_cfg[line]),
        .ctl_feq_cmd         (ctl_feq_cmd[line]),
        .ctl_cor_cfg         (ctl_cor_cfg[line]),
        .ctl_cor_start       (ctl_cor_start[line]),
        .line_tbl_state      (line_tbl_state[line]),
        .line_view           (line_view[line]),
        .line_irq_pending    (line_irq_pending[line]),
        .line_vcxo_word      (line_vcxo_word[line])
    );
  end

  gmb_ctl_slv_port #(
      .NUM_LINES(NUM_LINES)
  ) u_slv_port (
      .line_slv_job_valid  (line_slv_job_valid),
      .line_slv_job        (line_slv_job),
      .slv_line_job_taken  (slv_line_job_taken),
      .slv_line_job_refused(slv_line_job_refused),
      .slv_line_done       (slv_line_done),
      .ctl_slv_job_valid   (ctl_slv_job_valid),
      .slv_ctl_job_ready   (slv_ctl_job_ready),
      .ctl_slv_job         (ctl_slv_job),
      .slv_ctl_job_refused (slv_ctl_job_refused),
      .slv_ctl_done        (slv_ctl_done),
      .slv_ctl_result_line (slv_ctl_result.line)
  );

  gmb_ctl_global #(
      .NUM_LINES       (NUM_LINES),
      .LOG2N_MAX       (LOG2N_MAX),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_global (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_reg_access      (apb_reg_access),
      .apb_global_reg_valid(apb_global_reg_valid),
      .global_apb_rsp      (global_apb_rsp),
      .feq_ctl_event       (feq_ctl_event),
      .afe_ctl_overrun     (afe_ctl_overrun),
      .line_irq_pending    (line_irq_pending),
      .irq                 (irq)
  );

  // Register responses, zero from every block but the addressed one
  always_comb begin
    reg_apb_rsp = global_apb_rsp;
    for (int line = 0; line < NUM_LINES; line++) begin
      reg_apb_rsp = reg_apb_rsp | line_apb_rsp[line];
    end
  end

  gmb_ctl_tbl #(
      .NUM_LINES(NUM_LINES)
  ) u_tbl (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_tbl_access     (apb_tbl_access),
      .apb_tbl_valid      (apb_tbl_valid),
      .line_tbl_state     (line_tbl_state),
      .teq_ctl_line_busy  (teq_ctl_line_busy),
      .tbl_apb_ready      (tbl_apb_ready),
      .tbl_apb_rsp        (tbl_apb_rsp),
      .ctl_tbl_req        (ctl_tbl_req),
      .ctl_teq_tbl_valid  (ctl_teq_tbl_valid),
      .teq_ctl_tbl_ack    (teq_ctl_tbl_ack),
      .teq_ctl_tbl_rsp    (teq_ctl_tbl_rsp),
      .ctl_ref_tbl_valid  (ctl_ref_tbl_valid),
      .ref_ctl_tbl_ack    (ref_ctl_tbl_ack),
      .ref_ctl_tbl_rsp    (ref_ctl_tbl_rsp),
      .ctl_fcoef_tbl_valid(ctl_fcoef_tbl_valid),
      .fcoef_ctl_tbl_ack  (fcoef_ctl_tbl_ack),
      .fcoef_ctl_tbl_rsp  (fcoef_ctl_tbl_rsp),
      .ctl_fload_tbl_valid(ctl_fload_tbl_valid),
      .fload_ctl_tbl_ack  (fload_ctl_tbl_ack),
      .fload_ctl_tbl_rsp  (fload_ctl_tbl_rsp),
      .ctl_fgain_tbl_valid(ctl_fgain_tbl_valid),
      .fgain_ctl_tbl_ack  (fgain_ctl_tbl_ack),
      .fgain_ctl_tbl_rsp  (fgain_ctl_tbl_rsp),
      .ctl_facc_tbl_valid (ctl_facc_tbl_valid),
      .facc_ctl_tbl_ack   (facc_ctl_tbl_ack),
      .facc_ctl_tbl_rsp   (facc_ctl_tbl_rsp),
      .ctl_cor_tbl_valid  (ctl_cor_tbl_valid),
      .cor_ctl_tbl_ack    (cor_ctl_tbl_ack),
      .cor_ctl_tbl_rsp    (cor_ctl_tbl_rsp),
      .ctl_trk_tbl_valid  (ctl_trk_tbl_valid),
      .trk_ctl_tbl_ack    (trk_ctl_tbl_ack),
      .trk_ctl_tbl_rsp    (trk_ctl_tbl_rsp)
  );

  // Record slope source
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_rec_slope
    assign line_rec_slope[line] = ctl_line_cfg[line].track ? trk_ctl_slope[line] :
        ctl_line_cfg[line].slope;
  end

  gmb_ctl_rec #(
      .NUM_LINES(NUM_LINES)
  ) u_rec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .buf_ctl_commit_valid(buf_ctl_commit_valid),
      .buf_ctl_commit_line (buf_ctl_commit_line),
      .buf_ctl_commit_tag  (buf_ctl_commit_tag),
      .line_rec_slope      (line_rec_slope),
      .rec_feq_valid       (rec_feq_valid),
      .rec_feq_rec         (rec_feq_rec)
  );

  // VCXO words
  // While TRACK is set the word takes each word the tracker sends and holds
  // in between, so it keeps the register value until the tracker's first
  // update. The strobe marks a change only, whichever the source.
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_vcxo
    logic [VcxoWidth-1:0] vcxo_next;
    logic [VcxoWidth-1:0] vcxo_word_q;
    logic                 vcxo_update_q;

    always_comb begin
      if (!ctl_line_cfg[line].track) begin
        vcxo_next = line_vcxo_word[line];
      end else if (trk_ctl_vcxo_update[line]) begin
        vcxo_next = trk_ctl_vcxo_word[line];
      end else begin
        vcxo_next = vcxo_word_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vcxo_word_q <= '0;
      end else if (vcxo_next != vcxo_word_q) begin
        vcxo_word_q <= vcxo_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vcxo_update_q <= 1'b0;
      end else begin
        vcxo_update_q <= (vcxo_next != vcxo_word_q);
      end
    end

    assign vcxo_word[line]   = vcxo_word_q;
    assign vcxo_update[line] = vcxo_update_q;
  end

endmodule
