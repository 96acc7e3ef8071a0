// Coefficient and pattern windows of one direction
//
// COEF_DATA and PATTERN_DATA turn into one store request each, issued in the
// first access cycle and held until the store takes it. The access completes
// in the cycle of the store's response, which also carries the read data. A
// COEF_DATA access on the diagonal never reaches the store.

module gmb_vec_ctl_window
  import gmb_vec_pkg::*;
  import gmb_vec_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  gmb_vec_ctl_access_t apb_access,
    input  logic                apb_window_valid,
    output gmb_vec_ctl_rsp_t    window_apb_rsp,

    output logic                                   ctl_pat_req_valid,
    input  logic                                   pat_ctl_req_ready,
    output gmb_vec_pat_req_t                       ctl_pat_req,
    input  logic                                   pat_ctl_rsp_valid,
    input  logic             [VecPatternWidth-1:0] pat_ctl_rsp_data,

    output logic                                ctl_coef_req_valid,
    input  logic                                coef_ctl_req_ready,
    output gmb_vec_coef_req_t                   ctl_coef_req,
    input  logic                                coef_ctl_rsp_valid,
    input  logic              [VecRowWidth-1:0] coef_ctl_rsp_row
);

  localparam int unsigned CoefRowLow = 16;
  localparam int unsigned CoefColumnLow = 20;

  logic           [     VecToneWidth-1:0] coef_tone_q;
  logic           [     VecLineWidth-1:0] coef_row_line_q;
  logic           [     VecLineWidth-1:0] coef_column_q;
  logic           [     VecToneWidth-1:0] pattern_tone_q;
  logic                                   request_taken_q;
  logic           [VecTermIndexWidth-1:0] coef_term;
  logic                                   coef_diagonal;
  logic                                   strobe_error;
  logic                                   coef_store_access;
  logic                                   pattern_store_access;
  logic                                   coef_done;
  logic                                   pattern_done;
  logic                                   write_accept;
  logic           [  VecApbDataWidth-1:0] coef_rsp_word;
  gmb_vec_delta_t                         coef_delta;

  // Access decode
  assign coef_term = line_term(coef_row_line_q, coef_column_q);
  assign coef_diagonal = (coef_row_line_q == coef_column_q);
  assign strobe_error = apb_access.write && !apb_access.strb_full;

  assign coef_store_access = apb_window_valid && apb_access.offset == RegCoefData &&
      !strobe_error && !coef_diagonal;
  assign pattern_store_access = apb_window_valid && apb_access.offset == RegPatternData &&
      !strobe_error;

  // Store requests
  // The request is made of flops that cannot change during the access, so
  // it holds while the store keeps ready low.
  assign ctl_coef_req_valid = coef_store_access && !request_taken_q;
  assign ctl_pat_req_valid = pattern_store_access && !request_taken_q;

  always_comb begin
    coef_delta = '0;
    coef_delta.re = VecDeltaWidth'(signed'(apb_access.wdata[VecCoefWidth-1:0]));
    coef_delta.im = VecDeltaWidth'(signed'(apb_access.wdata[VecApbDataWidth-1:VecCoefWidth]));
  end

  always_comb begin
    ctl_coef_req = '0;
    ctl_coef_req.op = apb_access.write ? COEF_OP_WRITE : COEF_OP_READ;
    ctl_coef_req.row = {coef_tone_q, coef_row_line_q};
    for (int unsigned term = 0; term < VecTerms; term++) begin
      if (coef_term == VecTermIndexWidth'(term)) begin
        ctl_coef_req.term_en[term] = 1'b1;
        if (apb_access.write) begin
          ctl_coef_req.data[term] = coef_delta;
        end
      end
    end
  end

  assign ctl_pat_req.write = apb_access.write;
  assign ctl_pat_req.tone  = pattern_tone_q;
  assign ctl_pat_req.data  = apb_access.wdata[VecPatternWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_taken_q <= 1'b0;
    end else if ((ctl_coef_req_valid && coef_ctl_req_ready) ||
                 (ctl_pat_req_valid && pat_ctl_req_ready)) begin
      request_taken_q <= 1'b1;
    end else if (coef_done || pattern_done) begin
      request_taken_q <= 1'b0;
    end
  end

  assign coef_done = coef_store_access && request_taken_q && coef_ctl_rsp_valid;
  assign pattern_done = pattern_store_access && request_taken_q && pat_ctl_rsp_valid;

  // Response
  // The diagonal maps to no term, so the select stays inside the row
  always_comb begin
    coef_rsp_word = '0;
    for (int unsigned term = 0; term < VecTerms; term++) begin
      if (coef_term == VecTermIndexWidth'(term)) begin
        coef_rsp_word = coef_ctl_rsp_row[term*VecTermWidth+:VecTermWidth];
      end
    end
  end

  always_comb begin
    window_apb_rsp = '0;
    window_apb_rsp.ready = 1'b1;
    window_apb_rsp.error = strobe_error;
    unique case (apb_access.offset)
      RegCoefAddr: begin
        window_apb_rsp.rdata[VecToneWidth-1:0] = coef_tone_q;
        window_apb_rsp.rdata[CoefRowLow+:VecLineWidth] = coef_row_line_q;
        window_apb_rsp.rdata[CoefColumnLow+:VecLineWidth] = coef_column_q;
      end
      RegCoefData: begin
        if (coef_diagonal) begin
          window_apb_rsp.rdata = CoefDiagonal;
        end else if (!strobe_error) begin
          window_apb_rsp.ready = coef_done;
          window_apb_rsp.rdata = coef_rsp_word;
        end
      end
      RegPatternAddr: window_apb_rsp.rdata[VecToneWidth-1:0] = pattern_tone_q;
      RegPatternData: begin
        if (!strobe_error) begin
          window_apb_rsp.ready = pattern_done;
          window_apb_rsp.rdata = VecApbDataWidth'(pat_ctl_rsp_data);
        end
      end
      default: window_apb_rsp.error = 1'b1;
    endcase
  end

  // Address registers
  assign write_accept = apb_window_valid && apb_access.write && !strobe_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_tone_q     <= '0;
      coef_row_line_q <= '0;
      coef_column_q   <= '0;
    end else if (write_accept && apb_access.offset == RegCoefAddr) begin
      coef_tone_q     <= apb_access.wdata[VecToneWidth-1:0];
      coef_row_line_q <= apb_access.wdata[CoefRowLow+:VecLineWidth];
      coef_column_q   <= apb_access.wdata[CoefColumnLow+:VecLineWidth];
    end
  end

  // Every completed PATTERN_DATA access moves to the next tone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_tone_q <= '0;
    end else if (write_accept && apb_access.offset == RegPatternAddr) begin
      pattern_tone_q <= apb_access.wdata[VecToneWidth-1:0];
    end else if (pattern_done) begin
      pattern_tone_q <= pattern_tone_q + 1'b1;
    end
  end

endmodule
