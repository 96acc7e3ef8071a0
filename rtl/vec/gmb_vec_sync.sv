// Sync tracker of one direction: reference, phase and count, pattern RAM
//
// While the head symbol is the first member of a set, we divide the reference
// phase plus the step in set index by the sync period, three quotient bits per
// cycle, and hold the result until the matrix takes the symbol. Taking it
// moves the reference to the set. A commit from the registers restarts the
// division, so it wins over a set leaving in the same window. The block also
// owns the pattern RAM and, downstream, the table of recent sync sets.

module gmb_vec_sync
  import gmb_vec_pkg::*;
#(
    parameter bit UPSTREAM = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Division for the head symbol, and the matrix taking it
    input  logic                      head_valid,
    input  logic [   VecSeqWidth-1:0] head_index,
    output logic                      sync_ready,
    output logic                      sync_is_sync,
    output logic [   VecSeqWidth-1:0] sync_count,
    input  logic                      head_take,
    input  logic [VecPeriodWidth-1:0] sync_period,

    // Reference
    input  logic              ctl_mat_sync_commit,
    input  gmb_vec_sync_ref_t ctl_mat_sync_ref,
    output gmb_vec_sync_ref_t mat_ctl_sync_ref,

    // Downstream sync table
    input  logic                                  table_write,
    input  gmb_vec_sync_entry_t                   table_entry,
    input  logic                [VecSeqWidth-1:0] upd_sync_rd_count,
    output gmb_vec_sync_entry_t                   sync_upd_entry,

    // Pattern RAM users: matrix first, then the window, then the update unit
    input  logic                       mat_pat_rd_valid,
    input  logic [   VecToneWidth-1:0] mat_pat_rd_tone,
    output logic [VecPatternWidth-1:0] pat_mat_rd_data,

    input  logic                       upd_pat_rd_valid,
    output logic                       pat_upd_rd_ready,
    input  logic [   VecToneWidth-1:0] upd_pat_rd_tone,
    output logic                       pat_upd_rsp_valid,
    output logic [VecPatternWidth-1:0] pat_upd_rsp_data,

    input  logic                                   ctl_pat_req_valid,
    output logic                                   pat_ctl_req_ready,
    input  gmb_vec_pat_req_t                       ctl_pat_req,
    output logic                                   pat_ctl_rsp_valid,
    output logic             [VecPatternWidth-1:0] pat_ctl_rsp_data
);

  // Dividend of ref phase + step, 17 bits; remainder one bit wider than the period
  localparam int unsigned DividendWidth = VecSeqWidth + 1;
  localparam int unsigned RemainderWidth = VecPeriodWidth + 1;
  localparam int unsigned BitsPerCycle = 3;
  localparam int unsigned Rounds = (DividendWidth + BitsPerCycle - 1) / BitsPerCycle;
  localparam int unsigned PaddedWidth = Rounds * BitsPerCycle;
  localparam int unsigned StepCountWidth = $clog2(Rounds + 1);
  localparam int unsigned TableIndexWidth = $clog2(VecSyncTableDepth);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_RUN,
    DIV_DONE
  } div_state_e;

  div_state_e                             div_state_q;
  logic              [   VecSeqWidth-1:0] div_index_q;
  logic              [VecPeriodWidth-1:0] div_period_q;
  logic              [   PaddedWidth-1:0] div_dividend_q;
  logic              [   PaddedWidth-1:0] div_quotient_q;
  logic              [RemainderWidth-1:0] div_remainder_q;
  logic              [StepCountWidth-1:0] div_steps_q;
  logic              [   VecSeqWidth-1:0] div_step;
  logic              [ DividendWidth-1:0] div_dividend;
  logic              [RemainderWidth-1:0] div_next_remainder;
  logic              [  BitsPerCycle-1:0] div_bits;
  logic                                   div_restart;
  logic                                   div_start;
  gmb_vec_sync_ref_t                      ref_q;
  logic              [   VecSeqWidth-1:0] next_count;
  logic                                   unused_quotient;

  // Division
  // The step is cut to 16 bits before the add, so the wrap of the set index
  // is not carried into the dividend.
  assign div_step = head_index - ref_q.index;
  assign div_dividend = DividendWidth'(ref_q.phase) + DividendWidth'(div_step);

  // Restoring steps of one round
  always_comb begin
    logic [RemainderWidth-1:0] trial;
    div_next_remainder = div_remainder_q;
    for (int unsigned bit_index = 0; bit_index < BitsPerCycle; bit_index++) begin
      trial = {div_next_remainder[RemainderWidth-2:0], div_dividend_q[PaddedWidth-1-bit_index]};
      div_bits[BitsPerCycle-1-bit_index] = (trial >= RemainderWidth'(div_period_q));
      div_next_remainder = div_bits[BitsPerCycle-1-bit_index] ?
          (trial - RemainderWidth'(div_period_q)) : trial;
    end
  end

  // A new head, a period change or a commit throws the result away
  assign div_restart = ctl_mat_sync_commit || head_take
      || ((div_state_q != DIV_IDLE)
          && (!head_valid || (head_index != div_index_q) || (sync_period != div_period_q)));
  assign div_start = (div_state_q == DIV_IDLE) && head_valid && !ctl_mat_sync_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_state_q <= DIV_IDLE;
      div_steps_q <= '0;
    end else if (div_restart) begin
      div_state_q <= DIV_IDLE;
      div_steps_q <= '0;
    end else begin
      unique case (div_state_q)
        DIV_IDLE: begin
          if (div_start) begin
            div_state_q <= (sync_period == '0) ? DIV_DONE : DIV_RUN;
            div_steps_q <= StepCountWidth'(Rounds);
          end
        end
        DIV_RUN: begin
          div_steps_q <= div_steps_q - 1'b1;
          if (div_steps_q == StepCountWidth'(1)) begin
            div_state_q <= DIV_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (div_start) begin
      div_index_q     <= head_index;
      div_period_q    <= sync_period;
      div_dividend_q  <= PaddedWidth'(div_dividend);
      div_quotient_q  <= '0;
      div_remainder_q <= '0;
    end else if (div_state_q == DIV_RUN) begin
      div_dividend_q  <= div_dividend_q << BitsPerCycle;
      div_quotient_q  <= {div_quotient_q[PaddedWidth-BitsPerCycle-1:0], div_bits};
      div_remainder_q <= div_next_remainder;
    end
  end

  assign sync_ready = (div_state_q == DIV_DONE) && head_valid && (head_index == div_index_q)
      && (sync_period == div_period_q) && !ctl_mat_sync_commit;
  assign sync_is_sync = (div_period_q != '0) && (div_remainder_q == '0);
  assign unused_quotient = ^div_quotient_q[PaddedWidth-1:VecSeqWidth];
  assign next_count = ref_q.count + div_quotient_q[VecSeqWidth-1:0];
  assign sync_count = (div_period_q == '0) ? ref_q.count : next_count;

  // Reference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q <= '0;
    end else if (ctl_mat_sync_commit) begin
      ref_q <= ctl_mat_sync_ref;
    end else if (head_take) begin
      ref_q.index <= div_index_q;
      if (div_period_q != '0) begin
        ref_q.phase <= div_remainder_q[VecPeriodWidth-1:0];
        ref_q.count <= next_count;
      end
    end
  end

  assign mat_ctl_sync_ref = ref_q;

  // Pattern RAM
  // The matrix reads have a fixed latency, so they take the RAM whenever they
  // come, and their data is held one more cycle. The window goes before the
  // update unit because its access must finish within a bound.
  logic                       run_q;
  logic                       pat_en;
  logic                       pat_we;
  logic [   VecToneWidth-1:0] pat_addr;
  logic [VecPatternWidth-1:0] pat_rdata;
  logic                       ctl_take;
  logic                       upd_take;
  logic                       mat_read_q;
  logic                       ctl_rsp_q;
  logic                       upd_rsp_q;
  logic [VecPatternWidth-1:0] pat_mat_rd_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign pat_ctl_req_ready = run_q && !mat_pat_rd_valid;
  assign pat_upd_rd_ready  = run_q && !mat_pat_rd_valid && !ctl_pat_req_valid;
  assign ctl_take          = ctl_pat_req_valid && pat_ctl_req_ready;
  assign upd_take          = upd_pat_rd_valid && pat_upd_rd_ready;

  always_comb begin
    pat_en   = 1'b0;
    pat_we   = 1'b0;
    pat_addr = upd_pat_rd_tone;
    if (mat_pat_rd_valid) begin
      pat_en   = 1'b1;
      pat_addr = mat_pat_rd_tone;
    end else if (ctl_take) begin
      pat_en   = 1'b1;
      pat_we   = ctl_pat_req.write;
      pat_addr = ctl_pat_req.tone;
    end else if (upd_take) begin
      pat_en = 1'b1;
    end
  end

  gmb_ram_sp #(
      .DEPTH(VecTonesMax),
      .WIDTH(VecPatternWidth)
  ) u_pattern_ram (
      .clk      (clk),
      .ram_en   (pat_en),
      .ram_we   (pat_we),
      .ram_addr (pat_addr),
      .ram_wdata(ctl_pat_req.data),
      .ram_rdata(pat_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mat_read_q <= 1'b0;
      ctl_rsp_q  <= 1'b0;
      upd_rsp_q  <= 1'b0;
    end else begin
      mat_read_q <= mat_pat_rd_valid;
      ctl_rsp_q  <= ctl_take;
      upd_rsp_q  <= upd_take;
    end
  end

  always_ff @(posedge clk) begin
    if (mat_read_q) begin
      pat_mat_rd_data_q <= pat_rdata;
    end
  end

  assign pat_mat_rd_data   = pat_mat_rd_data_q;
  assign pat_ctl_rsp_valid = ctl_rsp_q;
  assign pat_ctl_rsp_data  = pat_rdata;
  assign pat_upd_rsp_valid = upd_rsp_q;
  assign pat_upd_rsp_data  = pat_rdata;

  // Downstream sync table, one entry per low bits of the sync count
  if (!UPSTREAM) begin : g_table
    gmb_vec_sync_entry_t                         table_q       [VecSyncTableDepth];
    logic                [VecSyncTableDepth-1:0] table_valid_q;
    logic                [  TableIndexWidth-1:0] write_slot;
    logic                [  TableIndexWidth-1:0] read_slot;
    gmb_vec_sync_entry_t                         read_entry;
    gmb_vec_sync_entry_t                         entry_q;

    assign write_slot = table_entry.count[TableIndexWidth-1:0];
    assign read_slot  = upd_sync_rd_count[TableIndexWidth-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_valid_q <= '0;
      end else if (table_write) begin
        table_valid_q[write_slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (table_write) begin
        table_q[write_slot] <= table_entry;
      end
    end

    // A write in the cycle of the read is seen by it
    always_comb begin
      if (table_write && (write_slot == read_slot)) begin
        read_entry = table_entry;
        read_entry.valid = 1'b1;
      end else begin
        read_entry = table_q[read_slot];
        read_entry.valid = table_valid_q[read_slot];
      end
      read_entry.valid = read_entry.valid && (read_entry.count == upd_sync_rd_count);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q <= '0;
      end else begin
        entry_q <= read_entry;
      end
    end

    assign sync_upd_entry = entry_q;

  end else begin : g_no_table
    logic                                  unused_write;
    gmb_vec_sync_entry_t                   unused_entry;
    logic                [VecSeqWidth-1:0] unused_count;

    assign unused_write   = table_write;
    assign unused_entry   = table_entry;
    assign unused_count   = upd_sync_rd_count;
    assign sync_upd_entry = '0;
  end

endmodule
