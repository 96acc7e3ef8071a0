// Clear engine of a coefficient store
//
// A clear walks every row in address order, which is tone by tone with the
// four row lines of a tone together. At each row it asks the coefficient
// store to clear the terms the command covers and, upstream, the direct-path
// store to clear D, skipping a row with nothing to do. The clear ends once the
// walk is over and neither store holds one of its changes.

module gmb_vec_coef_clear
  import gmb_vec_pkg::*;
#(
    parameter bit UPSTREAM = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Command and status
    input  logic           ctl_coef_clear_valid,
    input  gmb_vec_clear_t ctl_coef_clear,
    output gmb_vec_mask_t  coef_ctl_clear_busy,
    output logic           coef_ctl_clear_done,

    // Coefficient store
    output logic                       clr_coef_req_valid,
    input  logic                       coef_clr_req_ready,
    output logic [VecRowAddrWidth-1:0] clr_coef_req_row,
    output logic [       VecTerms-1:0] clr_coef_req_term_en,
    input  logic                       coef_clr_busy,

    // Direct-path store
    output logic                       clr_diag_req_valid,
    input  logic                       diag_clr_req_ready,
    output logic [VecRowAddrWidth-1:0] clr_diag_req_row,
    input  logic                       diag_clr_busy
);

  localparam logic [VecRowAddrWidth-1:0] LastRow = VecRowAddrWidth'(VecRows - 1);

  typedef enum logic [1:0] {
    CLEAR_IDLE  = 2'd0,
    CLEAR_WALK  = 2'd1,
    CLEAR_DRAIN = 2'd2
  } clear_state_e;

  clear_state_e                         state_q;
  gmb_vec_clear_t                       command_q;
  logic           [VecRowAddrWidth-1:0] row_q;
  logic                                 coef_done_q;
  logic                                 diag_done_q;
  logic           [   VecLineWidth-1:0] row_line;
  logic                                 row_whole;
  logic           [       VecTerms-1:0] term_en;
  logic                                 coef_need;
  logic                                 diag_need;
  logic                                 coef_handled;
  logic                                 diag_handled;
  logic                                 row_advance;
  logic                                 walk_end;
  logic                                 drain_end;

  // Terms of the row at the walk position
  assign row_line  = row_q[VecLineWidth-1:0];
  assign row_whole = command_q.all || command_q.lines[row_line];

  always_comb begin
    for (int unsigned term = 0; term < VecTerms; term++) begin
      term_en[term] = row_whole || command_q.lines[term_line(row_line, VecTermIndexWidth'(term))];
    end
  end

  assign coef_need = (state_q == CLEAR_WALK) && term_en != '0 && !coef_done_q;
  assign diag_need = UPSTREAM && (state_q == CLEAR_WALK) && row_whole && !diag_done_q;

  assign clr_coef_req_valid = coef_need;
  assign clr_coef_req_row = row_q;
  assign clr_coef_req_term_en = term_en;
  assign clr_diag_req_valid = diag_need;
  assign clr_diag_req_row = row_q;

  assign coef_handled = !coef_need || coef_clr_req_ready;
  assign diag_handled = !diag_need || diag_clr_req_ready;
  assign row_advance = (state_q == CLEAR_WALK) && coef_handled && diag_handled;
  assign walk_end = row_advance && row_q == LastRow;
  assign drain_end = (state_q == CLEAR_DRAIN) && !coef_clr_busy && !(UPSTREAM && diag_clr_busy);

  // Walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CLEAR_IDLE;
      command_q   <= '0;
      row_q       <= '0;
      coef_done_q <= 1'b0;
      diag_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        CLEAR_IDLE: begin
          if (ctl_coef_clear_valid) begin
            state_q     <= CLEAR_WALK;
            command_q   <= ctl_coef_clear;
            row_q       <= '0;
            coef_done_q <= 1'b0;
            diag_done_q <= 1'b0;
          end
        end
        CLEAR_WALK: begin
          if (row_advance) begin
            row_q       <= row_q + 1'b1;
            coef_done_q <= 1'b0;
            diag_done_q <= 1'b0;
          end else begin
            coef_done_q <= coef_done_q || (coef_need && coef_clr_req_ready);
            diag_done_q <= diag_done_q || (diag_need && diag_clr_req_ready);
          end
          if (walk_end) begin
            state_q <= CLEAR_DRAIN;
          end
        end
        CLEAR_DRAIN: begin
          if (drain_end) begin
            state_q <= CLEAR_IDLE;
          end
        end
        default: state_q <= CLEAR_IDLE;
      endcase
    end
  end

  // Status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ctl_clear_done <= 1'b0;
    end else begin
      coef_ctl_clear_done <= drain_end;
    end
  end

  always_comb begin
    coef_ctl_clear_busy = '0;
    if (state_q != CLEAR_IDLE) begin
      coef_ctl_clear_busy = command_q.all ? '1 : command_q.lines;
    end
  end

endmodule
