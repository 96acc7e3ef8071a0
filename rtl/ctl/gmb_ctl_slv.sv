// Solver job and result registers of one line
//
// A job start, from firmware or from the training sequencer, is offered to the
// shared solver with the job registers and the line's generation, and the line
// counts as busy until the solver's done pulse for it. The result lands in the
// result registers. A soft reset during the job turns its result into ABORTED
// and raises no interrupt, matching the TEQ, which drops the commit of a job
// whose line was reset. Like the training block, we judge writes to our own
// registers and the line ORs our verdict into its own.

module gmb_ctl_slv
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
  import gmb_slv_pkg::*;
#(
    parameter int unsigned LINE = 0
) (
    input logic clk,
    input logic rst_n,

    input  ctl_reg_access_t                    apb_reg_access,
    input  logic                               write_request,
    input  logic                               write_accept,
    input  logic                               soft_reset_accept,
    output logic                               slv_refused,
    output logic            [ApbDataWidth-1:0] slv_rdata,

    input logic [GenWidth-1:0] line_gen,
    input logic                bank_pending,
    input logic                cor_busy,
    input logic                tseq_job_start,
    input logic                tseq_busy,

    output logic            line_slv_job_valid,
    output gmb_slv_job_t    line_slv_job,
    input  logic            slv_line_job_taken,
    input  logic            slv_line_job_refused,
    input  logic            slv_line_done,
    input  gmb_slv_result_t slv_ctl_result,

    output logic                      slv_busy,
    output logic                      slv_done_event,
    output logic                      slv_failed_event,
    output logic                      job_end,
    output logic                      job_ok,
    output logic [CorDelay0Width-1:0] slv_delay
);

  typedef struct packed {
    logic [SlvTapsWidth-1:0]   taps;
    logic [SlvWindowWidth-1:0] window;
    logic [SlvDelaysWidth-1:0] delays;
    logic [SlvDelayWidth-1:0]  delay0;
    logic [SlvExpWidth-1:0]    iterations;
    logic [SlvExpWidth-1:0]    cor_exp;
    logic [SlvExpWidth-1:0]    rxx_exp;
    logic [SlvExpWidth-1:0]    load_exp;
    logic [SlvExpWidth-1:0]    shift_exp;
    logic [SlvExpWidth-1:0]    pivot_exp;
  } job_cfg_t;

  logic            [ApbDataWidth-1:0] wdata;
  logic                               strobe_full;
  logic                               hold;
  logic                               access_write_unused;

  // Job registers
  job_cfg_t                           cfg_q;
  logic            [ApbDataWidth-1:0] cfg0_word;
  logic            [ApbDataWidth-1:0] cfg1_word;
  logic            [ApbDataWidth-1:0] exp0_word;
  logic            [ApbDataWidth-1:0] exp1_word;
  logic            [ApbDataWidth-1:0] cfg0_new;
  logic            [ApbDataWidth-1:0] cfg1_new;
  logic            [ApbDataWidth-1:0] exp0_new;
  logic            [ApbDataWidth-1:0] exp1_new;
  logic                               cfg0_in_range;
  logic                               cfg1_in_range;

  // Job in flight
  logic                               cmd_job_start;
  logic                               job_start;
  logic                               offer_q;
  logic                               queued_q;
  logic                               aborted_q;
  logic                               job_taken;

  // Results
  gmb_slv_result_t                    result_q;
  logic                               done_q;
  logic                               refused_q;
  gmb_slv_result_t                    result_kept;
  logic            [ApbDataWidth-1:0] status_word;

  assign access_write_unused = apb_reg_access.write;
  assign wdata = apb_reg_access.wdata;
  assign strobe_full = &apb_reg_access.strb;
  assign hold = slv_busy || tseq_busy;

  // Job registers after the byte strobes
  assign cfg0_word = (ApbDataWidth'(cfg_q.taps) << SlvCfgTapsLow) |
      (ApbDataWidth'(cfg_q.window) << SlvCfgWindowLow) |
      (ApbDataWidth'(cfg_q.delays) << SlvCfgDelaysLow);
  assign cfg1_word = (ApbDataWidth'(cfg_q.delay0) << SlvCfgDelay0Low) |
      (ApbDataWidth'(cfg_q.iterations) << SlvCfgIterationsLow);
  assign exp0_word = (ApbDataWidth'(cfg_q.cor_exp) << SlvExpCorLow) |
      (ApbDataWidth'(cfg_q.rxx_exp) << SlvExpRxxLow);
  assign exp1_word = (ApbDataWidth'(cfg_q.load_exp) << SlvExpLoadLow) |
      (ApbDataWidth'(cfg_q.shift_exp) << SlvExpShiftLow) |
      (ApbDataWidth'(cfg_q.pivot_exp) << SlvExpPivotLow);

  assign cfg0_new = strobe_merge(cfg0_word, wdata, apb_reg_access.strb);
  assign cfg1_new = strobe_merge(cfg1_word, wdata, apb_reg_access.strb);
  assign exp0_new = strobe_merge(exp0_word, wdata, apb_reg_access.strb);
  assign exp1_new = strobe_merge(exp1_word, wdata, apb_reg_access.strb);

  assign cfg0_in_range =
      (SlvTapsWidth'(cfg0_new >> SlvCfgTapsLow) >= SlvTapsWidth'(SlvTapsMin)) &&
      (SlvTapsWidth'(cfg0_new >> SlvCfgTapsLow) <= SlvTapsWidth'(SlvTapsMax)) &&
      (SlvWindowWidth'(cfg0_new >> SlvCfgWindowLow) != '0) &&
      (SlvWindowWidth'(cfg0_new >> SlvCfgWindowLow) <= SlvWindowWidth'(SlvWindowMax)) &&
      (SlvDelaysWidth'(cfg0_new >> SlvCfgDelaysLow) != '0) &&
      (SlvDelaysWidth'(cfg0_new >> SlvCfgDelaysLow) <= SlvDelaysWidth'(SlvDelaysMax));
  assign cfg1_in_range = (SlvExpWidth'(cfg1_new >> SlvCfgIterationsLow) != '0);

  // Refusals
  always_comb begin
    slv_refused = 1'b0;
    if (write_request) begin
      unique case (apb_reg_access.reg_offset)
        RegSlvCfg0: slv_refused = !cfg0_in_range || hold;
        RegSlvCfg1: slv_refused = !cfg1_in_range || hold;
        RegSlvExp0, RegSlvExp1: slv_refused = hold;
        RegSlvCmd:
        slv_refused = !strobe_full || (wdata[SlvCmdStartBit] && (hold || bank_pending || cor_busy));
        RegSlvStatus, RegSlvDelay, RegSlvMse, RegSlvFailed, RegSlvResidual, RegSlvScale:
        slv_refused = 1'b1;
        default: slv_refused = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.taps   <= SlvTapsWidth'(SlvTapsMin);
      cfg_q.window <= SlvWindowWidth'(1);
      cfg_q.delays <= SlvDelaysWidth'(1);
    end else if (write_accept && (apb_reg_access.reg_offset == RegSlvCfg0)) begin
      cfg_q.taps   <= SlvTapsWidth'(cfg0_new >> SlvCfgTapsLow);
      cfg_q.window <= SlvWindowWidth'(cfg0_new >> SlvCfgWindowLow);
      cfg_q.delays <= SlvDelaysWidth'(cfg0_new >> SlvCfgDelaysLow);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.delay0     <= '0;
      cfg_q.iterations <= SlvExpWidth'(SlvIterationsReset);
    end else if (write_accept && (apb_reg_access.reg_offset == RegSlvCfg1)) begin
      cfg_q.delay0     <= SlvDelayWidth'(cfg1_new >> SlvCfgDelay0Low);
      cfg_q.iterations <= SlvExpWidth'(cfg1_new >> SlvCfgIterationsLow);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.cor_exp <= '0;
      cfg_q.rxx_exp <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegSlvExp0)) begin
      cfg_q.cor_exp <= SlvExpWidth'(exp0_new >> SlvExpCorLow);
      cfg_q.rxx_exp <= SlvExpWidth'(exp0_new >> SlvExpRxxLow);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.load_exp  <= SlvExpWidth'(SlvLoadExpReset);
      cfg_q.shift_exp <= SlvExpWidth'(SlvShiftExpReset);
      cfg_q.pivot_exp <= SlvExpWidth'(SlvPivotExpReset);
    end else if (write_accept && (apb_reg_access.reg_offset == RegSlvExp1)) begin
      cfg_q.load_exp  <= SlvExpWidth'(exp1_new >> SlvExpLoadLow);
      cfg_q.shift_exp <= SlvExpWidth'(exp1_new >> SlvExpShiftLow);
      cfg_q.pivot_exp <= SlvExpWidth'(exp1_new >> SlvExpPivotLow);
    end
  end

  // Job offer
  // A soft reset withdraws an offer that the solver has not taken. Once taken,
  // the job is aborted by the soft reset pulse and still ends with a done.
  assign cmd_job_start = write_accept && (apb_reg_access.reg_offset == RegSlvCmd) &&
      wdata[SlvCmdStartBit];
  assign job_start = cmd_job_start || (tseq_job_start && !soft_reset_accept);
  assign job_taken = offer_q && slv_line_job_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (job_start) begin
      offer_q <= 1'b1;
    end else if (job_taken || soft_reset_accept) begin
      offer_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= 1'b0;
    end else if (job_taken && !slv_line_job_refused) begin
      queued_q <= 1'b1;
    end else if (slv_line_done) begin
      queued_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (slv_line_done || job_start) begin
      aborted_q <= 1'b0;
    end else if (soft_reset_accept && (queued_q || (job_taken && !slv_line_job_refused))) begin
      aborted_q <= 1'b1;
    end
  end

  always_comb begin
    line_slv_job            = '0;
    line_slv_job.line       = SlvLineWidth'(LINE);
    line_slv_job.gen        = line_gen;
    line_slv_job.taps       = cfg_q.taps;
    line_slv_job.window     = cfg_q.window;
    line_slv_job.delays     = cfg_q.delays;
    line_slv_job.delay0     = cfg_q.delay0;
    line_slv_job.cor_exp    = cfg_q.cor_exp;
    line_slv_job.rxx_exp    = cfg_q.rxx_exp;
    line_slv_job.load_exp   = cfg_q.load_exp;
    line_slv_job.shift_exp  = cfg_q.shift_exp;
    line_slv_job.pivot_exp  = cfg_q.pivot_exp;
    line_slv_job.iterations = cfg_q.iterations;
  end

  assign line_slv_job_valid = offer_q;
  assign slv_busy = offer_q || queued_q;

  // Results
  always_comb begin
    result_kept = slv_ctl_result;
    if (aborted_q) begin
      result_kept        = '0;
      result_kept.line   = slv_ctl_result.line;
      result_kept.gen    = slv_ctl_result.gen;
      result_kept.status = SLV_ABORTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (slv_line_done) begin
      result_q <= result_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= 1'b0;
      refused_q <= 1'b0;
    end else if (job_start) begin
      done_q    <= 1'b0;
      refused_q <= 1'b0;
    end else if (slv_line_done) begin
      done_q <= 1'b1;
    end else if (job_taken && slv_line_job_refused) begin
      done_q    <= 1'b1;
      refused_q <= 1'b1;
    end
  end

  assign slv_done_event = slv_line_done && !aborted_q && (slv_ctl_result.status == SLV_OK);
  assign slv_failed_event = (slv_line_done && !aborted_q && (slv_ctl_result.status != SLV_OK)) ||
      (job_taken && slv_line_job_refused);

  always_comb begin
    status_word = '0;
    status_word[SlvStatusBusyBit] = slv_busy;
    status_word[SlvStatusDoneBit] = done_q;
    status_word[SlvStatusResultLow+:2] = result_q.status;
    status_word[SlvStatusRefusedBit] = refused_q;
  end

  // Job end as the training sequencer sees it
  assign job_end = slv_line_done || (job_taken && slv_line_job_refused);
  assign job_ok = slv_line_done && !aborted_q && (slv_ctl_result.status == SLV_OK);
  assign slv_delay = CorDelay0Width'(result_q.delay);

  // Read data
  always_comb begin
    unique case (apb_reg_access.reg_offset)
      RegSlvCfg0: slv_rdata = cfg0_word;
      RegSlvCfg1: slv_rdata = cfg1_word;
      RegSlvExp0: slv_rdata = exp0_word;
      RegSlvExp1: slv_rdata = exp1_word;
      RegSlvStatus: slv_rdata = status_word;
      RegSlvDelay:
      slv_rdata = (ApbDataWidth'(result_q.delay_index) << SlvDelayIndexLow) |
          ApbDataWidth'(result_q.delay);
      RegSlvMse: slv_rdata = result_q.mse;
      RegSlvFailed: slv_rdata = result_q.failed;
      RegSlvResidual: slv_rdata = result_q.residual;
      RegSlvScale: slv_rdata = ApbDataWidth'(signed'(result_q.tap_scale));
      default: slv_rdata = '0;
    endcase
  end

  // Line and generation of the result are the job's own, known here already
  logic result_id_unused;
  assign result_id_unused = ^{result_q.line, result_q.gen};

endmodule
