// Per-line training and error power state of the FEQ
//
// Each line has a training state (average, last averaged symbol in flight,
// wait for the reference symbol, coefficient calculation) and an error power
// window. Both advance when the framing logic starts a symbol of the line, and
// the average and the calculation end when the last write of that symbol's
// last tone is done. We also count the writes in flight per line, so that no
// symbol starts while an earlier one can still change a word that it reads.

module gmb_feq_lines
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input gmb_line_cfg_t     [NUM_LINES-1:0] ctl_line_cfg,
    input gmb_line_cmd_t     [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_feq_line_cfg_t [NUM_LINES-1:0] ctl_feq_cfg,
    input gmb_feq_line_cmd_t [NUM_LINES-1:0] ctl_feq_cmd,

    // Symbol about to start
    input  logic                            sym_start,
    input  logic           [ LineWidth-1:0] sym_line,
    input  logic                            sym_reference,
    input  logic           [EpochWidth-1:0] sym_epoch,
    output gmb_feq_flags_t                  sym_flags,

    // Symbol in progress
    input logic sym_active,
    input logic active_coef_writes,

    // Tones issued and written
    input logic                          tone_issue,
    input logic          [LineWidth-1:0] tone_line,
    input logic                          tone_writes,
    input logic                          tone_coef_writes,
    input logic                          done_valid,
    input gmb_feq_done_t                 done,

    output logic [NUM_LINES-1:0] line_writes_pending,
    output logic [NUM_LINES-1:0] line_wants_reference,
    output logic [NUM_LINES-1:0] line_acc_sums,

    output gmb_feq_line_status_t [NUM_LINES-1:0] feq_ctl_status,
    output gmb_feq_line_event_t  [NUM_LINES-1:0] feq_ctl_line_event
);

  // A tone writes at most 35 cycles after it starts and tones start every
  // second cycle at most, so 18 writes per line can be in flight.
  localparam int unsigned PendingWidth = 5;
  localparam int unsigned WindowCountWidth = 1 << FeqEpowerLog2Width;

  typedef enum logic [2:0] {
    TRAIN_IDLE,
    TRAIN_SUM,
    TRAIN_CLOSE,
    TRAIN_WAIT_REFERENCE,
    TRAIN_CALC
  } train_state_e;

  typedef enum logic [1:0] {
    EPOWER_IDLE,
    EPOWER_RUN,
    EPOWER_CLOSE
  } epower_state_e;

  train_state_e  [NUM_LINES-1:0]                           train_state_q;
  epower_state_e [NUM_LINES-1:0]                           epower_state_q;
  logic          [NUM_LINES-1:0][FeqTrainSymbolsWidth-1:0] train_count_q;
  logic          [NUM_LINES-1:0][    WindowCountWidth-1:0] window_count_q;
  logic          [NUM_LINES-1:0][   FeqZeroCountWidth-1:0] zero_count_q;
  logic          [NUM_LINES-1:0][        PendingWidth-1:0] pending_q;
  logic          [NUM_LINES-1:0][        PendingWidth-1:0] coef_pending_q;
  logic          [NUM_LINES-1:0]                           acc_sums_q;
  logic          [NUM_LINES-1:0]                           train_done_q;
  logic          [NUM_LINES-1:0]                           epower_done_q;
  logic          [NUM_LINES-1:0]                           sym_hit;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_hit
    assign sym_hit[line] = (sym_line == LineWidth'(line));
  end

  // Flags of the symbol about to start
  always_comb begin
    sym_flags = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (sym_hit[line]) begin
        sym_flags.reference_symbol = sym_reference;
        sym_flags.adapt = !sym_reference && ctl_line_cfg[line].adapt;
        sym_flags.step = ctl_feq_cfg[line].step;
        sym_flags.epower = !sym_reference && (epower_state_q[line] == EPOWER_RUN);
        sym_flags.epower_first = (window_count_q[line] == '0);
        sym_flags.epower_last = (window_count_q[line] ==
                                 (WindowCountWidth'(1) << ctl_feq_cfg[line].epower_log2) - 1'b1);
        sym_flags.train_sum = !sym_reference && (train_state_q[line] == TRAIN_SUM) &&
            (sym_epoch == ctl_feq_cfg[line].train_epoch);
        sym_flags.train_first = (train_count_q[line] == '0);
        sym_flags.train_last = (train_count_q[line] ==
                                (FeqTrainSymbolsWidth'(1) << ctl_feq_cfg[line].train_log2) - 1'b1);
        sym_flags.train_calc = sym_reference && (train_state_q[line] == TRAIN_WAIT_REFERENCE);
        sym_flags.writes = sym_flags.adapt || sym_flags.epower || sym_flags.train_sum ||
            sym_flags.train_calc;
      end
    end
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    logic start_here;
    logic issue_here;
    logic done_here;
    logic coef_issue_here;
    logic coef_done_here;
    logic soft_reset;

    assign start_here = sym_start && sym_hit[line];
    assign issue_here = tone_issue && tone_writes && (tone_line == LineWidth'(line));
    assign done_here = done_valid && (done.line == LineWidth'(line));
    assign coef_issue_here = issue_here && tone_coef_writes;
    assign coef_done_here = done_here && (done.flags.adapt || done.flags.train_calc);
    assign soft_reset = ctl_line_cmd[line].soft_reset;

    // Training
    // The average is complete only once the last tone of its last symbol has
    // written its sum, so TRAIN_AVERAGED never shows while sums still change.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        train_state_q[line] <= TRAIN_IDLE;
        train_count_q[line] <= '0;
      end else if (soft_reset) begin
        train_state_q[line] <= TRAIN_IDLE;
      end else if (ctl_feq_cmd[line].train_start) begin
        train_state_q[line] <= TRAIN_SUM;
        train_count_q[line] <= '0;
      end else if (start_here && sym_flags.train_sum) begin
        train_count_q[line] <= train_count_q[line] + 1'b1;
        if (sym_flags.train_last) begin
          train_state_q[line] <= TRAIN_CLOSE;
        end
      end else if (done_here && done.last && done.flags.train_last &&
                   train_state_q[line] == TRAIN_CLOSE) begin
        train_state_q[line] <= TRAIN_WAIT_REFERENCE;
      end else if (start_here && sym_flags.train_calc) begin
        train_state_q[line] <= TRAIN_CALC;
      end else if (done_here && done.last && done.flags.train_calc &&
                   train_state_q[line] == TRAIN_CALC) begin
        train_state_q[line] <= TRAIN_IDLE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        train_done_q[line] <= 1'b0;
      end else begin
        train_done_q[line] <= !soft_reset && done_here && done.last && done.flags.train_calc &&
            (train_state_q[line] == TRAIN_CALC);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zero_count_q[line] <= '0;
      end else if (ctl_feq_cmd[line].train_start) begin
        zero_count_q[line] <= '0;
      end else if (done_here && done.zeroed && !(&zero_count_q[line])) begin
        zero_count_q[line] <= zero_count_q[line] + 1'b1;
      end
    end

    // Error power window
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epower_state_q[line] <= EPOWER_IDLE;
        window_count_q[line] <= '0;
      end else if (soft_reset) begin
        epower_state_q[line] <= EPOWER_IDLE;
      end else if (ctl_feq_cmd[line].epower_start) begin
        epower_state_q[line] <= EPOWER_RUN;
        window_count_q[line] <= '0;
      end else if (start_here && sym_flags.epower) begin
        window_count_q[line] <= window_count_q[line] + 1'b1;
        if (sym_flags.epower_last) begin
          epower_state_q[line] <= EPOWER_CLOSE;
        end
      end else if (done_here && done.last && done.flags.epower_last &&
                   epower_state_q[line] == EPOWER_CLOSE) begin
        epower_state_q[line] <= EPOWER_IDLE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epower_done_q[line] <= 1'b0;
      end else begin
        epower_done_q[line] <= !soft_reset && done_here && done.last && done.flags.epower_last &&
            (epower_state_q[line] == EPOWER_CLOSE);
      end
    end

    // Accumulator view follows the last start
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_sums_q[line] <= 1'b0;
      end else if (ctl_feq_cmd[line].train_start) begin
        acc_sums_q[line] <= 1'b1;
      end else if (ctl_feq_cmd[line].epower_start) begin
        acc_sums_q[line] <= 1'b0;
      end
    end

    // Writes in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[line] <= '0;
      end else if (issue_here != done_here) begin
        pending_q[line] <= issue_here ? pending_q[line] + 1'b1 : pending_q[line] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coef_pending_q[line] <= '0;
      end else if (coef_issue_here != coef_done_here) begin
        coef_pending_q[line] <= coef_issue_here ? coef_pending_q[line] + 1'b1 :
            coef_pending_q[line] - 1'b1;
      end
    end

    // A reference symbol that returns right behind the last averaged one is
    // kept, and it starts once that symbol's writes are done.
    assign line_writes_pending[line] = (pending_q[line] != '0);
    assign line_wants_reference[line] = (train_state_q[line] == TRAIN_CLOSE) ||
        (train_state_q[line] == TRAIN_WAIT_REFERENCE);
    assign line_acc_sums[line] = acc_sums_q[line];

    // Status for control
    assign feq_ctl_status[line].train_busy = (train_state_q[line] != TRAIN_IDLE);
    assign feq_ctl_status[line].train_averaged = (train_state_q[line] == TRAIN_WAIT_REFERENCE);
    assign feq_ctl_status[line].epower_busy = (epower_state_q[line] != EPOWER_IDLE);
    // A symbol that writes coefficients keeps the line busy to its end, even
    // after a soft reset has ended training.
    assign feq_ctl_status[line].coef_busy = (coef_pending_q[line] != '0) ||
        (train_state_q[line] == TRAIN_WAIT_REFERENCE) || (train_state_q[line] == TRAIN_CALC) ||
        (sym_active && sym_hit[line] && active_coef_writes);
    assign feq_ctl_status[line].zero_count = zero_count_q[line];
    assign feq_ctl_status[line].train_symbols = train_count_q[line];
    assign feq_ctl_line_event[line].train_done = train_done_q[line];
    assign feq_ctl_line_event[line].epower_done = epower_done_q[line];
  end

endmodule
