// TEQ coefficient banks, their table port and the solver's staging copy

module gmb_teq_coef
  import gmb_pkg::*;
#(
    parameter  int unsigned NUM_LINES      = 1,
    parameter  int unsigned MULTS          = 8,
    parameter  int unsigned DRAIN_CYCLES   = 18,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1,
    localparam int unsigned Groups         = TeqTapsMax / MULTS,
    localparam int unsigned GroupWidth     = (Groups > 1) ? $clog2(Groups) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic         ctl_teq_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         teq_ctl_tbl_ack,
    output gmb_tbl_rsp_t teq_ctl_tbl_rsp,

    input logic                      stage_valid,
    input logic [   TeqTapWidth-1:0] stage_index,
    input logic [  TeqCoefWidth-1:0] stage_value,
    input logic                      commit_valid,
    input logic [LineIndexWidth-1:0] commit_line,
    input logic                      commit_bank,

    input  logic                      beat_valid,
    input  logic [LineIndexWidth-1:0] beat_line,
    output logic [     NUM_LINES-1:0] line_busy,

    input  logic [LineIndexWidth-1:0]                   mac_coef_line,
    input  logic                                        mac_coef_bank,
    input  logic [    GroupWidth-1:0]                   mac_coef_group,
    output logic [         MULTS-1:0][TeqCoefWidth-1:0] mac_coef_value
);

  localparam int unsigned Banks = 2;
  localparam int unsigned MultIndexWidth = $clog2(MULTS);
  localparam int unsigned DrainWidth = $clog2(DRAIN_CYCLES + 1);

  typedef logic [TeqCoefWidth-1:0] coef_t;

  // Taps are stored as group and multiplier, so the datapath picks a whole
  // group without index arithmetic.
  coef_t                      coef_q        [NUM_LINES] [Banks] [Groups][MULTS];
  coef_t                      stage_q       [   Groups] [MULTS];

  logic  [LineIndexWidth-1:0] read_line;
  logic                       table_serve;
  logic  [LineIndexWidth-1:0] table_line;
  logic                       table_bank;
  logic  [    GroupWidth-1:0] table_group;
  logic  [    GroupWidth-1:0] stage_group;
  logic  [MultIndexWidth-1:0] table_mult;
  coef_t                      table_wdata;
  coef_t                      table_word;
  logic                       table_ack_q;
  coef_t                      table_rdata_q;
  logic  [    DrainWidth-1:0] drain_q       [NUM_LINES];

  // Table decode
  // Control holds the request until the acknowledge, so a request is served
  // only in a cycle that does not carry its own acknowledge.
  assign table_serve = ctl_teq_tbl_valid && !table_ack_q;
  assign table_line  = (NUM_LINES > 1) ? ctl_tbl_req.line[LineIndexWidth-1:0] : '0;
  assign table_bank  = ctl_tbl_req.entry[TeqTapWidth];
  assign table_mult  = ctl_tbl_req.entry[MultIndexWidth-1:0];
  assign table_wdata = ctl_tbl_req.wdata[TeqCoefWidth-1:0];

  if (Groups > 1) begin : g_group_decode
    assign table_group = ctl_tbl_req.entry[TeqTapWidth-1:MultIndexWidth];
    assign stage_group = stage_index[TeqTapWidth-1:MultIndexWidth];
  end else begin : g_single_group
    assign table_group = '0;
    assign stage_group = '0;
  end

  // Banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        for (int b = 0; b < Banks; b++) begin
          for (int g = 0; g < Groups; g++) begin
            for (int m = 0; m < MULTS; m++) begin
              coef_q[l][b][g][m] <= '0;
            end
          end
        end
      end
    end else if (commit_valid) begin
      coef_q[commit_line][commit_bank] <= stage_q;
    end else if (table_serve && ctl_tbl_req.write) begin
      coef_q[table_line][table_bank][table_group][table_mult] <= table_wdata;
    end
  end

  // Solver staging, one copy for all lines, because the solver writes the taps
  // of one job and commits them before the next job can write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < Groups; g++) begin
        for (int m = 0; m < MULTS; m++) begin
          stage_q[g][m] <= '0;
        end
      end
    end else if (stage_valid) begin
      stage_q[stage_group][stage_index[MultIndexWidth-1:0]] <= stage_value;
    end
  end

  // Table response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ack_q <= 1'b0;
    end else begin
      table_ack_q <= table_serve;
    end
  end

  // Lines are selected by compare, so an index past the last line reads zero
  always_comb begin
    table_word = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (table_line == LineIndexWidth'(l)) begin
        table_word |= coef_q[l][table_bank][table_group][table_mult];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_serve) begin
      table_rdata_q <= table_word;
    end
  end

  always_comb begin
    teq_ctl_tbl_rsp = '0;
    teq_ctl_tbl_rsp.rdata[ApbDataWidth-1:0] = ApbDataWidth'(signed'(table_rdata_q));
  end

  assign teq_ctl_tbl_ack = table_ack_q;

  // Beats in flight per line
  // A beat of the line is in the pipeline for DRAIN_CYCLES after it arrives,
  // and control holds a bank write of a disabled line until none is left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        drain_q[l] <= '0;
      end
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        if (beat_valid && (beat_line == LineIndexWidth'(l))) begin
          drain_q[l] <= DrainWidth'(DRAIN_CYCLES);
        end else if (drain_q[l] != '0) begin
          drain_q[l] <= drain_q[l] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      line_busy[l] = (drain_q[l] != '0);
    end
  end

  // Datapath read
  assign read_line = (NUM_LINES > 1) ? mac_coef_line : '0;

  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      mac_coef_value[m] = '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        if (read_line == LineIndexWidth'(l)) begin
          mac_coef_value[m] |= coef_q[l][mac_coef_bank][mac_coef_group][m];
        end
      end
    end
  end

  // Entries past one bank pair and the upper data bits are never sent
  logic unused_table_fields;
  assign unused_table_fields = ^{
    ctl_tbl_req.line,
    ctl_tbl_req.entry[TableAddrWidth-1:TeqTapWidth+1],
    ctl_tbl_req.wdata[TableDataWidth-1:TeqCoefWidth]
  };

endmodule
