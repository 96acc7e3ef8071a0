// Direct-path window of the upstream block
//
// A DIAG_D_RE read fetches the whole row from the store into a snapshot and
// returns its real part. DIAG_D_IM, DIAG_R and DIAG_R_EXP read the snapshot.
// A DIAG_D_RE write only stages the real part, and the DIAG_D_IM write sends
// both parts to the store as one WRITE.

module gmb_vec_ctl_diag
  import gmb_vec_pkg::*;
  import gmb_vec_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  gmb_vec_ctl_access_t apb_access,
    input  logic                apb_diag_valid,
    output gmb_vec_ctl_rsp_t    diag_apb_rsp,

    output logic              ctl_diag_req_valid,
    input  logic              diag_ctl_req_ready,
    output gmb_vec_diag_req_t ctl_diag_req,
    input  logic              diag_ctl_rsp_valid,
    input  gmb_vec_diag_row_t diag_ctl_rsp_row
);

  localparam int unsigned DiagLineLow = 16;
  localparam int unsigned RecipValidBit = 31;

  logic [     VecToneWidth-1:0] diag_tone_q;
  logic [     VecLineWidth-1:0] diag_line_q;
  logic [ VecDiagPartWidth-1:0] staged_re_q;
  logic [ VecDiagPartWidth-1:0] snapshot_d_im_q;
  logic                         snapshot_r_valid_q;
  logic [ VecRecipExpWidth-1:0] snapshot_r_exp_q;
  logic [VecRecipPartWidth-1:0] snapshot_r_re_q;
  logic [VecRecipPartWidth-1:0] snapshot_r_im_q;
  logic                         request_taken_q;
  logic                         strobe_error;
  logic                         store_read;
  logic                         store_write;
  logic                         store_access;
  logic                         store_done;
  logic                         write_accept;

  // Access decode
  assign strobe_error = apb_access.write && !apb_access.strb_full;
  assign store_read = !apb_access.write && apb_access.offset == RegDiagDRe;
  assign store_write = apb_access.write && apb_access.strb_full && apb_access.offset == RegDiagDIm;
  assign store_access = apb_diag_valid && (store_read || store_write);
  assign store_done = store_access && request_taken_q && diag_ctl_rsp_valid;

  // Store request
  assign ctl_diag_req_valid = store_access && !request_taken_q;
  assign ctl_diag_req.op = store_write ? DIAG_OP_WRITE : DIAG_OP_READ;
  assign ctl_diag_req.row = {diag_tone_q, diag_line_q};
  assign ctl_diag_req.re = store_write ? VecDiagDeltaWidth'(signed'(staged_re_q)) : '0;
  assign ctl_diag_req.im = store_write ? VecDiagDeltaWidth'(signed'(apb_access.wdata)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_taken_q <= 1'b0;
    end else if (ctl_diag_req_valid && diag_ctl_req_ready) begin
      request_taken_q <= 1'b1;
    end else if (store_done) begin
      request_taken_q <= 1'b0;
    end
  end

  // Response
  always_comb begin
    diag_apb_rsp = '0;
    diag_apb_rsp.ready = 1'b1;
    diag_apb_rsp.error = strobe_error;
    unique case (apb_access.offset)
      RegDiagAddr: begin
        diag_apb_rsp.rdata[VecToneWidth-1:0] = diag_tone_q;
        diag_apb_rsp.rdata[DiagLineLow+:VecLineWidth] = diag_line_q;
      end
      RegDiagDRe: begin
        if (store_read) begin
          diag_apb_rsp.ready = store_done;
          diag_apb_rsp.rdata = diag_ctl_rsp_row.d_re;
        end
      end
      RegDiagDIm: begin
        if (store_write) begin
          diag_apb_rsp.ready = store_done;
        end else begin
          diag_apb_rsp.rdata = snapshot_d_im_q;
        end
      end
      RegDiagR: begin
        diag_apb_rsp.error = apb_access.write;
        diag_apb_rsp.rdata = {snapshot_r_im_q, snapshot_r_re_q};
      end
      RegDiagRExp: begin
        diag_apb_rsp.error = apb_access.write;
        diag_apb_rsp.rdata[VecRecipExpWidth-1:0] = snapshot_r_exp_q;
        diag_apb_rsp.rdata[RecipValidBit] = snapshot_r_valid_q;
      end
      default: diag_apb_rsp.error = 1'b1;
    endcase
  end

  // Address, staged real part and snapshot
  assign write_accept = apb_diag_valid && apb_access.write && !strobe_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_tone_q <= '0;
      diag_line_q <= '0;
    end else if (write_accept && apb_access.offset == RegDiagAddr) begin
      diag_tone_q <= apb_access.wdata[VecToneWidth-1:0];
      diag_line_q <= apb_access.wdata[DiagLineLow+:VecLineWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_re_q <= '0;
    end else if (write_accept && apb_access.offset == RegDiagDRe) begin
      staged_re_q <= apb_access.wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_d_im_q    <= '0;
      snapshot_r_valid_q <= 1'b0;
      snapshot_r_exp_q   <= '0;
      snapshot_r_re_q    <= '0;
      snapshot_r_im_q    <= '0;
    end else if (store_done && store_read) begin
      snapshot_d_im_q    <= diag_ctl_rsp_row.d_im;
      snapshot_r_valid_q <= diag_ctl_rsp_row.r_valid;
      snapshot_r_exp_q   <= diag_ctl_rsp_row.r_exp;
      snapshot_r_re_q    <= diag_ctl_rsp_row.r_re;
      snapshot_r_im_q    <= diag_ctl_rsp_row.r_im;
    end
  end

endmodule
