// Correlation memory: two banks, solver and table ports, clear and write-back
//
// Words of even and odd address sit in two one-port banks. The solver reads
// in address order, so it takes each bank at most every other cycle during a
// burst, and the table window and our own engine use the gaps. The engine
// zeroes a line's words when a job starts and adds each finished pass into
// them, one word at a time with a saturating read-modify-write.

module gmb_cor_mem
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    // Solver read port, data exactly two cycles after the request
    input  logic                        slv_cor_rd_valid,
    input  logic [       LineWidth-1:0] slv_cor_rd_line,
    input  logic [CorWordAddrWidth-1:0] slv_cor_rd_addr,
    output logic [    CorWordWidth-1:0] cor_slv_rd_data,

    // Table window
    input  logic         ctl_cor_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         cor_ctl_tbl_ack,
    output gmb_tbl_rsp_t cor_ctl_tbl_rsp,

    // Pass ends and accumulators
    input  logic                           lanes_mem_marker_valid,
    input  cor_marker_t                    lanes_mem_marker,
    output logic        [   LineWidth-1:0] mem_lanes_line,
    output logic        [ CorLagWidth-1:0] mem_lanes_lag,
    input  logic signed [CorWordWidth-1:0] lanes_mem_acc,

    input  logic [NUM_LINES-1:0][CorJobIdWidth-1:0] seq_line_job,
    input  logic [NUM_LINES-1:0]                    seq_line_start,
    output logic [NUM_LINES-1:0]                    mem_seq_busy,
    output logic [NUM_LINES-1:0]                    mem_seq_job_done,
    output logic [NUM_LINES-1:0]                    mem_line_saturated
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankWords = 1 << (CorWordAddrWidth - 1);
  localparam int unsigned BankDepth = NUM_LINES * BankWords;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned SumWidth = CorWordWidth + 1;
  localparam logic signed [CorWordWidth-1:0] WordMax = {1'b0, {(CorWordWidth - 1) {1'b1}}};
  localparam logic signed [CorWordWidth-1:0] WordMin = {1'b1, {(CorWordWidth - 1) {1'b0}}};
  localparam logic [CorWordAddrWidth-1:0] LastWord = CorWordAddrWidth'(CorWords - 1);

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_CLEAR,
    ENG_READ,
    ENG_ADD,
    ENG_WRITE
  } engine_state_e;

  // Banks
  logic          [           Banks-1:0]                    bank_en;
  logic          [           Banks-1:0]                    bank_we;
  logic          [           Banks-1:0][BankAddrWidth-1:0] bank_addr;
  logic          [           Banks-1:0][ CorWordWidth-1:0] bank_wdata;
  logic          [           Banks-1:0][ CorWordWidth-1:0] bank_rdata;

  // Requesters
  logic          [           Banks-1:0]                    solver_use;
  logic                                                    solver_bank_q;
  logic                                                    solver_read_q;

  logic                                                    table_busy_q;
  logic                                                    table_want;
  logic                                                    table_bank;
  logic                                                    table_go;
  logic          [           Banks-1:0]                    table_use;
  logic          [           Banks-1:0]                    engine_use;
  logic                                                    table_read_s1;
  logic                                                    table_access_s1;
  logic                                                    table_bank_s1;

  engine_state_e                                           engine_state_q;
  logic          [       LineWidth-1:0]                    engine_line_q;
  logic          [   CorJobIdWidth-1:0]                    engine_job_q;
  cor_pass_t                                               engine_pass_q;
  logic          [CorWordAddrWidth-1:0]                    engine_word_q;
  logic          [     CorLagWidth-1:0]                    engine_lag_q;
  logic          [    CorWordWidth-1:0]                    engine_sum_q;
  logic signed   [    CorWordWidth-1:0]                    engine_acc_q;
  logic                                                    engine_bank_q;
  logic          [CorWordAddrWidth-1:0]                    engine_wb_word;
  logic                                                    engine_want;
  logic                                                    engine_write;
  logic          [CorWordAddrWidth-1:0]                    engine_addr;
  logic          [    CorWordWidth-1:0]                    engine_wdata;
  logic                                                    engine_go;
  logic                                                    engine_stale;
  logic signed   [        SumWidth-1:0]                    engine_sum;
  logic                                                    engine_clamped;

  // Line work waiting for the engine
  logic          [       NUM_LINES-1:0]                    clear_pending_q;
  logic          [       NUM_LINES-1:0]                    wb_pending_q;
  cor_pass_t     [       NUM_LINES-1:0]                    wb_pass_q;
  logic          [   CorJobIdWidth-1:0]                    engine_line_job;
  logic          [   CorJobIdWidth-1:0]                    pick_line_job;
  cor_pass_t                                               pick_line_pass;
  logic          [       NUM_LINES-1:0][CorJobIdWidth-1:0] wb_job_q;
  logic          [       NUM_LINES-1:0]                    wb_live;
  logic                                                    pick_valid;
  logic                                                    pick_clear;
  logic          [       LineWidth-1:0]                    pick_line;
  logic          [       NUM_LINES-1:0]                    engine_line_done;

  function automatic logic [BankAddrWidth-1:0] bank_address(
      input logic [LineWidth-1:0] line, input logic [CorWordAddrWidth-2:0] bank_word);
    return BankAddrWidth'({line, bank_word});
  endfunction

  // Word of accumulator lag j in a pass
  function automatic logic [CorWordAddrWidth-1:0] pass_word(input cor_kind_e kind,
                                                            input logic [CorPassWidth-1:0] group,
                                                            input logic [CorLagWidth-1:0] lag);
    logic [CorWordAddrWidth-1:0] group_start;
    group_start = (CorWordAddrWidth'(group) << 5) + (CorWordAddrWidth'(group) << 3);
    unique case (kind)
      COR_KIND_RYY: return CorWordAddrWidth'(CorRyyBase) + CorWordAddrWidth'(lag);
      COR_KIND_CROSS:
      return CorWordAddrWidth'(CorCrossBase + CorLags - 1) + group_start - CorWordAddrWidth'(lag);
      default: return CorWordAddrWidth'(CorRxxBase) + group_start + CorWordAddrWidth'(lag);
    endcase
  endfunction

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    gmb_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(CorWordWidth)
    ) u_ram (
        .clk      (clk),
        .ram_en   (bank_en[bank]),
        .ram_we   (bank_we[bank]),
        .ram_addr (bank_addr[bank]),
        .ram_wdata(bank_wdata[bank]),
        .ram_rdata(bank_rdata[bank])
    );
  end

  // Solver reads take their bank first
  for (genvar bank = 0; bank < Banks; bank++) begin : g_solver_use
    assign solver_use[bank] = slv_cor_rd_valid && (slv_cor_rd_addr[0] == 1'(bank));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solver_read_q <= 1'b0;
      solver_bank_q <= 1'b0;
    end else begin
      solver_read_q <= slv_cor_rd_valid;
      solver_bank_q <= slv_cor_rd_addr[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_slv_rd_data <= '0;
    end else if (solver_read_q) begin
      cor_slv_rd_data <= bank_rdata[solver_bank_q];
    end
  end

  // Table accesses come next
  // The request stays valid through its acknowledge, so the busy flag holds
  // until then to avoid serving it twice.
  assign table_want = ctl_cor_tbl_valid && !table_busy_q;
  assign table_bank = ctl_tbl_req.entry[0];
  assign table_go   = table_want && !solver_use[table_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy_q <= 1'b0;
    end else if (table_go) begin
      table_busy_q <= 1'b1;
    end else if (cor_ctl_tbl_ack) begin
      table_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_access_s1 <= 1'b0;
      table_read_s1   <= 1'b0;
      table_bank_s1   <= 1'b0;
      cor_ctl_tbl_ack <= 1'b0;
    end else begin
      table_access_s1 <= table_go;
      table_read_s1   <= table_go && !ctl_tbl_req.write;
      table_bank_s1   <= table_bank;
      cor_ctl_tbl_ack <= table_access_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_ctl_tbl_rsp <= '0;
    end else if (table_access_s1) begin
      cor_ctl_tbl_rsp.err <= 1'b0;
      cor_ctl_tbl_rsp.rdata <= table_read_s1 ? TableDataWidth'(signed'(bank_rdata[table_bank_s1])) :
          '0;
    end
  end

  // Engine work per line
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_work
    assign wb_live[line] = wb_pending_q[line] && (wb_job_q[line] == seq_line_job[line]);
    assign mem_seq_busy[line] = clear_pending_q[line] || wb_live[line];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_pending_q[line] <= 1'b0;
      end else if (seq_line_start[line]) begin
        clear_pending_q[line] <= 1'b1;
      end else if (engine_line_done[line] && (engine_state_q == ENG_CLEAR)) begin
        clear_pending_q[line] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wb_pending_q[line] <= 1'b0;
        wb_pass_q[line]    <= '0;
        wb_job_q[line]     <= '0;
      end else if (lanes_mem_marker_valid && (lanes_mem_marker.line == LineWidth'(line)) &&
                   (lanes_mem_marker.job == seq_line_job[line])) begin
        wb_pending_q[line] <= 1'b1;
        wb_pass_q[line]    <= lanes_mem_marker.pass;
        wb_job_q[line]     <= lanes_mem_marker.job;
      end else if (!wb_live[line] || (engine_line_done[line] && (engine_state_q != ENG_CLEAR))) begin
        wb_pending_q[line] <= 1'b0;
      end
    end
  end

  // Clears go first, then write-backs, lowest line first
  always_comb begin
    pick_valid = 1'b0;
    pick_clear = 1'b0;
    pick_line  = '0;
    for (int line = NUM_LINES - 1; line >= 0; line--) begin
      if (wb_live[line]) begin
        pick_valid = 1'b1;
        pick_line  = LineWidth'(line);
      end
    end
    for (int line = NUM_LINES - 1; line >= 0; line--) begin
      if (clear_pending_q[line]) begin
        pick_valid = 1'b1;
        pick_clear = 1'b1;
        pick_line  = LineWidth'(line);
      end
    end
  end

  // Line selects by compare, which also covers line numbers the build lacks
  always_comb begin
    engine_line_job = '0;
    pick_line_job   = '0;
    pick_line_pass  = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      engine_line_job = engine_line_job |
          ({CorJobIdWidth{engine_line_q == LineWidth'(line)}} & seq_line_job[line]);
      pick_line_job = pick_line_job |
          ({CorJobIdWidth{pick_line == LineWidth'(line)}} & seq_line_job[line]);
      pick_line_pass = pick_line_pass |
          ({$bits(cor_pass_t) {pick_line == LineWidth'(line)}} & wb_pass_q[line]);
    end
  end

  // Engine request
  assign engine_stale   = (engine_job_q != engine_line_job);
  assign engine_wb_word = pass_word(engine_pass_q.kind, engine_pass_q.group, engine_lag_q);

  always_comb begin
    engine_want  = 1'b0;
    engine_write = 1'b0;
    engine_addr  = engine_wb_word;
    engine_wdata = engine_sum_q;
    unique case (engine_state_q)
      ENG_CLEAR: begin
        engine_want  = !engine_stale;
        engine_write = 1'b1;
        engine_addr  = engine_word_q;
        engine_wdata = '0;
      end
      ENG_READ: engine_want = !engine_stale;
      ENG_WRITE: begin
        engine_want  = !engine_stale;
        engine_write = 1'b1;
      end
      default:  ;
    endcase
  end

  assign engine_go = engine_want && !solver_use[engine_addr[0]] &&
      !(table_go && (table_bank == engine_addr[0]));

  // The first lag is taken from the pending pass when the engine picks it
  logic pass_low_unused;

  assign pass_low_unused = ^engine_pass_q.lag_low;

  // Read-modify-write sum, read data valid in the cycle after the read
  assign mem_lanes_line  = engine_line_q;
  assign mem_lanes_lag   = engine_lag_q;
  // The accumulator and the bank are picked while the read waits, so the add
  // stage starts from registers.
  always_ff @(posedge clk) begin
    if (engine_state_q == ENG_READ) begin
      engine_acc_q  <= lanes_mem_acc;
      engine_bank_q <= engine_wb_word[0];
    end
  end

  assign engine_sum = SumWidth'(signed'(bank_rdata[engine_bank_q])) + SumWidth'(engine_acc_q);
  assign engine_clamped = (engine_sum > SumWidth'(WordMax)) || (engine_sum < SumWidth'(WordMin));

  always_ff @(posedge clk) begin
    if (engine_state_q == ENG_ADD) begin
      if (engine_sum > SumWidth'(WordMax)) begin
        engine_sum_q <= WordMax;
      end else if (engine_sum < SumWidth'(WordMin)) begin
        engine_sum_q <= WordMin;
      end else begin
        engine_sum_q <= CorWordWidth'(engine_sum);
      end
    end
  end

  always_comb begin
    mem_line_saturated = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if ((engine_state_q == ENG_ADD) && engine_clamped && (engine_line_q == LineWidth'(line)) &&
          !engine_stale) begin
        mem_line_saturated[line] = 1'b1;
      end
    end
  end

  // Engine sequence
  always_comb begin
    engine_line_done = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if ((engine_line_q == LineWidth'(line)) && engine_go) begin
        unique case (engine_state_q)
          ENG_CLEAR: engine_line_done[line] = (engine_word_q == LastWord);
          ENG_WRITE: engine_line_done[line] = (engine_lag_q + 1'b1 == engine_pass_q.lag_high);
          default:   ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state_q <= ENG_IDLE;
      engine_line_q  <= '0;
      engine_job_q   <= '0;
      engine_pass_q  <= '0;
      engine_word_q  <= '0;
      engine_lag_q   <= '0;
    end else begin
      unique case (engine_state_q)
        ENG_IDLE: begin
          if (pick_valid) begin
            engine_state_q <= pick_clear ? ENG_CLEAR : ENG_READ;
            engine_line_q  <= pick_line;
            engine_job_q   <= pick_line_job;
            engine_pass_q  <= pick_line_pass;
            engine_word_q  <= '0;
            engine_lag_q   <= pick_line_pass.lag_low;
          end
        end
        ENG_CLEAR: begin
          if (engine_stale || (engine_go && (engine_word_q == LastWord))) begin
            engine_state_q <= ENG_IDLE;
          end else if (engine_go) begin
            engine_word_q <= engine_word_q + 1'b1;
          end
        end
        ENG_READ: begin
          if (engine_stale) begin
            engine_state_q <= ENG_IDLE;
          end else if (engine_go) begin
            engine_state_q <= ENG_ADD;
          end
        end
        ENG_ADD: engine_state_q <= ENG_WRITE;
        ENG_WRITE: begin
          if (engine_stale || (engine_go && (engine_lag_q + 1'b1 == engine_pass_q.lag_high))) begin
            engine_state_q <= ENG_IDLE;
          end else if (engine_go) begin
            engine_state_q <= ENG_READ;
            engine_lag_q   <= engine_lag_q + 1'b1;
          end
        end
        default: engine_state_q <= ENG_IDLE;
      endcase
    end
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_done
    assign mem_seq_job_done[line] = engine_line_done[line] && (engine_state_q == ENG_WRITE) &&
        engine_pass_q.last && !engine_stale;
  end

  // Bank ports
  for (genvar bank = 0; bank < Banks; bank++) begin : g_use
    assign table_use[bank]  = table_go && (table_bank == 1'(bank));
    assign engine_use[bank] = engine_go && (engine_addr[0] == 1'(bank));
  end

  always_comb begin
    bank_en    = '0;
    bank_we    = '0;
    bank_addr  = '0;
    bank_wdata = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (solver_use[bank]) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = bank_address(slv_cor_rd_line, slv_cor_rd_addr[CorWordAddrWidth-1:1]);
      end else if (table_use[bank]) begin
        bank_en[bank]    = 1'b1;
        bank_we[bank]    = ctl_tbl_req.write;
        bank_addr[bank]  = bank_address(ctl_tbl_req.line, ctl_tbl_req.entry[CorWordAddrWidth-1:1]);
        bank_wdata[bank] = ctl_tbl_req.wdata[CorWordWidth-1:0];
      end else if (engine_use[bank]) begin
        bank_en[bank]    = 1'b1;
        bank_we[bank]    = engine_write;
        bank_addr[bank]  = bank_address(engine_line_q, engine_addr[CorWordAddrWidth-1:1]);
        bank_wdata[bank] = engine_wdata;
      end
    end
  end

endmodule
