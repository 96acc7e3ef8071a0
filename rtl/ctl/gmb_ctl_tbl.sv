// Table window router
//
// A table access is judged against the line's state in its first access
// cycle. A legal one is sent to the owning unit, whose valid is held until the
// one-cycle ack, and the formatted response completes the transfer in the
// cycle after. Two-word entries (FEQ coefficients, accumulator pairs and
// correlations) serve their high word from the snapshot taken by the last
// low-word read, and a low-word write only fills the staging register, so
// neither reaches the owning unit.

module gmb_ctl_tbl
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input  ctl_tbl_access_t                 apb_tbl_access,
    input  logic                            apb_tbl_valid,
    input  ctl_line_state_t [NUM_LINES-1:0] line_tbl_state,
    input  logic            [NUM_LINES-1:0] teq_ctl_line_busy,
    output logic                            tbl_apb_ready,
    output ctl_reg_rsp_t                    tbl_apb_rsp,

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
    input  gmb_tbl_rsp_t trk_ctl_tbl_rsp
);

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_WAIT,
    TBL_DONE,
    TBL_HOLD
  } tbl_state_e;

  tbl_state_e                              tbl_state_q;
  ctl_line_state_t                         line_state;
  logic                                    line_teq_busy;
  logic                                    teq_hold;
  logic                                    table_access;
  logic                                    strobe_full;
  logic                                    write_refused;
  logic                                    local_access;
  logic                                    immediate;
  logic                                    issue;
  logic                                    ack;
  logic                                    ack_taken;
  gmb_tbl_rsp_t                            unit_rsp;
  logic            [       TableCount-1:0] valid_q;
  gmb_tbl_req_t                            req_q;
  ctl_table_e                              table_q;
  logic                                    two_word_table;
  logic                                    two_word_read_q;
  logic            [     ApbDataWidth-1:0] rdata_q;
  logic                                    error_q;
  logic            [     ApbDataWidth-1:0] snapshot_q;
  logic            [     ApbDataWidth-1:0] staging_q;
  logic            [     ApbDataWidth-1:0] unit_word;
  logic            [     ApbDataWidth-1:0] unit_word1;
  logic            [FcoefImagExtWidth-1:0] unit_imag;
  logic            [     ApbDataWidth-1:0] unit_cor_word1;

  function automatic logic [ApbDataWidth-1:0] sign_extend_coef(
      input logic [FeqCoefWidth-1:0] value);
    return ApbDataWidth'(signed'(value));
  endfunction

  // Line state of the access
  always_comb begin
    line_state = '0;
    line_teq_busy = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (apb_tbl_access.line == LineWidth'(line)) begin
        line_state = line_tbl_state[line];
        line_teq_busy = teq_ctl_line_busy[line];
      end
    end
  end

  // Refusals
  // The tracker checks its own words and ranges and answers a refused write
  // with an error, so its window is only held to full strobes here.
  assign table_access = apb_tbl_valid;
  assign strobe_full  = &apb_tbl_access.strb;

  always_comb begin
    write_refused = 1'b0;
    unique case (apb_tbl_access.table_sel)
      TBL_TEQ:
      write_refused = line_state.bank_pending ||
          (line_state.enable && (apb_tbl_access.bank == line_state.active_bank)) ||
          (line_state.slv_busy && (apb_tbl_access.bank != line_state.active_bank));
      TBL_FLOAD:
      write_refused = (apb_tbl_access.bank == line_state.active_load_bank) ? line_state.enable :
          line_state.load_armed;
      TBL_FCOEF: write_refused = line_state.adapt || line_state.coef_busy;
      TBL_FACC: write_refused = 1'b1;
      TBL_REF: write_refused = line_state.ref_pending;
      TBL_COR: write_refused = line_state.cor_busy || line_state.slv_busy;
      default: write_refused = 1'b0;
    endcase
    if (!strobe_full) begin
      write_refused = 1'b1;
    end
  end

  // Accesses served here: word 1 reads from the snapshot, word 0 writes to
  // staging, and every refused write
  assign two_word_table = (apb_tbl_access.table_sel == TBL_FCOEF) ||
      (apb_tbl_access.table_sel == TBL_FACC) || (apb_tbl_access.table_sel == TBL_COR);
  assign local_access = two_word_table &&
      (apb_tbl_access.write ? !apb_tbl_access.coef_word1 : apb_tbl_access.coef_word1);
  assign immediate = table_access && (tbl_state_q == TBL_IDLE) &&
      (local_access || (apb_tbl_access.write && write_refused));

  // A disabled line's samples still in the TEQ read its banks, so a bank
  // write waits for them here. The line takes no new samples, so the wait
  // ends within the TEQ's latency.
  assign teq_hold = (apb_tbl_access.table_sel == TBL_TEQ) && apb_tbl_access.write &&
      !line_state.enable && line_teq_busy;
  assign issue = table_access && !teq_hold &&
      (((tbl_state_q == TBL_IDLE) && !immediate) || (tbl_state_q == TBL_HOLD));

  // Acknowledge of the table in use
  always_comb begin
    unique case (table_q)
      TBL_TEQ: begin
        ack      = teq_ctl_tbl_ack;
        unit_rsp = teq_ctl_tbl_rsp;
      end
      TBL_REF: begin
        ack      = ref_ctl_tbl_ack;
        unit_rsp = ref_ctl_tbl_rsp;
      end
      TBL_FCOEF: begin
        ack      = fcoef_ctl_tbl_ack;
        unit_rsp = fcoef_ctl_tbl_rsp;
      end
      TBL_FLOAD: begin
        ack      = fload_ctl_tbl_ack;
        unit_rsp = fload_ctl_tbl_rsp;
      end
      TBL_FACC: begin
        ack      = facc_ctl_tbl_ack;
        unit_rsp = facc_ctl_tbl_rsp;
      end
      TBL_COR: begin
        ack      = cor_ctl_tbl_ack;
        unit_rsp = cor_ctl_tbl_rsp;
      end
      TBL_TRK: begin
        ack      = trk_ctl_tbl_ack;
        unit_rsp = trk_ctl_tbl_rsp;
      end
      default: begin
        ack      = fgain_ctl_tbl_ack;
        unit_rsp = fgain_ctl_tbl_rsp;
      end
    endcase
  end

  assign ack_taken = (tbl_state_q == TBL_WAIT) && ack;

  // Read data as the APB word
  assign unit_imag = FcoefImagExtWidth'(signed'(unit_rsp.rdata[FcoefWord1Low+:FeqCoefWidth]));
  assign unit_word1 = (ApbDataWidth'(unit_rsp.rdata[FcoefWord1Low+FcoefExpLow+:FeqExpWidth]) <<
                       FcoefExpLow) | ApbDataWidth'(unit_imag);

  assign unit_cor_word1 = ApbDataWidth'(signed'(unit_rsp.rdata[ApbDataWidth+:CorWord1Width]));

  always_comb begin
    unique case (table_q)
      TBL_TEQ, TBL_FCOEF, TBL_FGAIN: unit_word = sign_extend_coef(unit_rsp.rdata[FeqCoefWidth-1:0]);
      default: unit_word = unit_rsp.rdata[ApbDataWidth-1:0];
    endcase
  end

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_state_q <= TBL_IDLE;
    end else begin
      unique case (tbl_state_q)
        TBL_IDLE: begin
          if (issue) begin
            tbl_state_q <= TBL_WAIT;
          end else if (table_access && !immediate) begin
            tbl_state_q <= TBL_HOLD;
          end
        end
        TBL_HOLD: if (issue) tbl_state_q <= TBL_WAIT;
        TBL_WAIT: if (ack_taken) tbl_state_q <= TBL_DONE;
        TBL_DONE: if (table_access) tbl_state_q <= TBL_IDLE;
        default:  tbl_state_q <= TBL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (issue) begin
      valid_q <= TableCount'(1) << apb_tbl_access.table_sel;
    end else if (ack_taken) begin
      valid_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q           <= '0;
      table_q         <= TBL_TEQ;
      two_word_read_q <= 1'b0;
    end else if (issue) begin
      req_q.write <= apb_tbl_access.write;
      req_q.line <= apb_tbl_access.line;
      req_q.entry <= apb_tbl_access.entry;
      req_q.wdata <= two_word_table ? {apb_tbl_access.wdata, staging_q} :
          TableDataWidth'(apb_tbl_access.wdata);
      table_q <= apb_tbl_access.table_sel;
      two_word_read_q <= two_word_table && !apb_tbl_access.write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (ack_taken) begin
      rdata_q <= req_q.write ? '0 : unit_word;
      error_q <= unit_rsp.err;
    end
  end

  // Two-word entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (ack_taken && two_word_read_q) begin
      unique case (table_q)
        TBL_COR:  snapshot_q <= unit_cor_word1;
        TBL_FACC: snapshot_q <= unit_rsp.rdata[FcoefWord1Low+:ApbDataWidth];
        default:  snapshot_q <= unit_word1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else if (immediate && apb_tbl_access.write && local_access && !write_refused) begin
      staging_q <= apb_tbl_access.wdata;
    end
  end

  // Response
  always_comb begin
    tbl_apb_ready       = 1'b0;
    tbl_apb_rsp.rdata   = '0;
    tbl_apb_rsp.refused = 1'b0;
    if (immediate) begin
      tbl_apb_ready       = 1'b1;
      tbl_apb_rsp.refused = apb_tbl_access.write && write_refused;
      if (!apb_tbl_access.write) begin
        tbl_apb_rsp.rdata = snapshot_q;
      end
    end else if (table_access && (tbl_state_q == TBL_DONE)) begin
      tbl_apb_ready       = 1'b1;
      tbl_apb_rsp.rdata   = rdata_q;
      tbl_apb_rsp.refused = error_q;
    end
  end

  assign ctl_tbl_req         = req_q;
  assign ctl_teq_tbl_valid   = valid_q[TBL_TEQ];
  assign ctl_ref_tbl_valid   = valid_q[TBL_REF];
  assign ctl_fcoef_tbl_valid = valid_q[TBL_FCOEF];
  assign ctl_fload_tbl_valid = valid_q[TBL_FLOAD];
  assign ctl_fgain_tbl_valid = valid_q[TBL_FGAIN];
  assign ctl_facc_tbl_valid  = valid_q[TBL_FACC];
  assign ctl_cor_tbl_valid   = valid_q[TBL_COR];
  assign ctl_trk_tbl_valid   = valid_q[TBL_TRK];

endmodule
