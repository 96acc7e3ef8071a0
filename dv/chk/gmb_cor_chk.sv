// Checker for gmb_cor

module gmb_cor_chk
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
#(
    parameter  int unsigned NUM_LINES     = 1,
    parameter  int unsigned LANES         = 8,
    localparam int unsigned Groups        = LANES / CorLanesPerGroup,
    localparam int unsigned Banks         = 2,
    localparam int unsigned BankDepth     = NUM_LINES * (1 << (CorWordAddrWidth - 1)),
    localparam int unsigned BankAddrWidth = $clog2(BankDepth)
) (
    input logic clk,
    input logic rst_n,

    // Serializer
    input logic tim_teq_valid,
    input logic beat_valid,
    input logic beat_last_slot,

    // Queue
    input logic                         queue_push,
    input logic                         queue_pop,
    input logic [CorQueueFillWidth-1:0] queue_fill,

    // Lanes
    input logic      [Groups-1:0]                                            issue_item_valid,
    input cor_item_t [Groups-1:0]                                            issue_item,
    input logic      [Groups-1:0]                                            read_valid,
    input logic      [Groups-1:0][       LineWidth-1:0]                      read_line,
    input logic      [Groups-1:0][    CorItemWidth-1:0]                      read_item,
    input logic      [Groups-1:0]                                            add_valid,
    input logic      [Groups-1:0][       LineWidth-1:0]                      add_line,
    input logic      [Groups-1:0][    CorItemWidth-1:0]                      add_item,
    input logic      [Groups-1:0]                                            add_first,
    input logic      [Groups-1:0][CorLanesPerGroup-1:0][CorProductWidth-1:0] add_value,
    input logic      [Groups-1:0][CorLanesPerGroup-1:0][   CorWordWidth-1:0] add_acc,
    input logic      [Groups-1:0][CorLanesPerGroup-1:0][   CorWordWidth-1:0] add_result,

    // Memory
    input logic [Banks-1:0]                    bank_en,
    input logic [Banks-1:0]                    bank_we,
    input logic [Banks-1:0][BankAddrWidth-1:0] bank_addr,
    input logic [Banks-1:0][ CorWordWidth-1:0] bank_wdata,
    input logic [Banks-1:0]                    solver_use,
    input logic [Banks-1:0]                    table_use,
    input logic [Banks-1:0]                    engine_use,

    input logic                        slv_cor_rd_valid,
    input logic [       LineWidth-1:0] slv_cor_rd_line,
    input logic [CorWordAddrWidth-1:0] slv_cor_rd_addr,
    input logic [    CorWordWidth-1:0] cor_slv_rd_data,

    input logic ctl_cor_tbl_valid,
    input logic cor_ctl_tbl_ack,

    // Pass start against pending memory work
    input logic pass_start_due,
    input logic pass_memory_busy
);

  localparam int unsigned RecordWaitMax = 22;
  localparam int unsigned TableAckMax = 16;
  localparam int unsigned SumWidth = CorWordWidth + 1;
  localparam int unsigned StampWidth = 32;
  localparam logic signed [SumWidth-1:0] WordMax = SumWidth'({1'b0, {(CorWordWidth - 1) {1'b1}}});
  localparam logic signed [SumWidth-1:0] WordMin = -(SumWidth'(1) << (CorWordWidth - 1));

  // Serializer and queue
  property p_beat_after_serializer;
    @(posedge clk) disable iff (!rst_n) tim_teq_valid |-> (!beat_valid || beat_last_slot);
  endproperty
  a_beat_after_serializer :
  assert property (p_beat_after_serializer)
  else $error("beat arrived while the serializer was busy");

  property p_queue_no_overflow;
    @(posedge clk) disable iff (!rst_n) queue_push |-> (32'(queue_fill) < CorQueueDepth) || queue_pop;
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow)
  else $error("correlator queue overflow");

  property p_queue_no_underflow;
    @(posedge clk) disable iff (!rst_n) queue_pop |-> (queue_fill != '0);
  endproperty
  a_queue_no_underflow :
  assert property (p_queue_no_underflow)
  else $error("correlator queue pop while empty");

  // Lane budget: every record leaves the queue within two beats' worth of
  // cycles of entering it.
  logic [StampWidth-1:0] now_q;
  logic [StampWidth-1:0] stamp_q     [$];
  logic [StampWidth-1:0] wait_cycles;
  logic                  wait_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      stamp_q.delete();
    end else begin
      now_q <= now_q + 1'b1;
      if (queue_pop && (stamp_q.size() != 0)) begin
        void'(stamp_q.pop_front());
      end
      if (queue_push) begin
        stamp_q.push_back(now_q);
      end
    end
  end

  assign wait_known  = (stamp_q.size() != 0);
  assign wait_cycles = wait_known ? now_q - stamp_q[0] : '0;

  property p_record_budget;
    @(posedge clk) disable iff (!rst_n) queue_pop && wait_known |-> wait_cycles <= RecordWaitMax;
  endproperty
  a_record_budget :
  assert property (p_record_budget)
  else $error("a record waited more than %0d cycles for the lanes", RecordWaitMax);

  // Lane groups and accumulator hazards
  logic same_item_issued;
  logic read_meets_add;

  always_comb begin
    same_item_issued = 1'b0;
    read_meets_add   = 1'b0;
    for (int first = 0; first < Groups; first++) begin
      for (int second = first + 1; second < Groups; second++) begin
        if (issue_item_valid[first] && issue_item_valid[second] &&
            (issue_item[first].line == issue_item[second].line) &&
            (issue_item[first].item == issue_item[second].item)) begin
          same_item_issued = 1'b1;
        end
      end
      for (int other = 0; other < Groups; other++) begin
        if (read_valid[first] && add_valid[other] && (read_line[first] == add_line[other]) &&
            (read_item[first] == add_item[other])) begin
          read_meets_add = 1'b1;
        end
      end
    end
  end

  a_groups_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !same_item_issued)
  else $error("two lane groups work the same line and item");

  a_no_accumulator_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) !read_meets_add)
  else $error("accumulator read while its update is in the add stage");

  // Accumulators saturate and never wrap
  logic add_wrong;

  always_comb begin
    add_wrong = 1'b0;
    for (int group = 0; group < Groups; group++) begin
      for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
        logic signed [SumWidth-1:0] sum;
        logic signed [SumWidth-1:0] expected;
        sum = SumWidth'(signed'(add_value[group][lane]));
        if (!add_first[group]) begin
          sum = sum + SumWidth'(signed'(add_acc[group][lane]));
        end
        expected = (sum > WordMax) ? WordMax : (sum < WordMin) ? WordMin : sum;
        if (add_valid[group] && (SumWidth'(signed'(add_result[group][lane])) != expected)) begin
          add_wrong = 1'b1;
        end
      end
    end
  end

  a_accumulator_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) !add_wrong)
  else $error("accumulator result is not the saturated sum");

  // Memory banks: one access per cycle, solver never delayed
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {solver_use[bank], table_use[bank], engine_use[bank]}
    ))
    else $error("bank %0d granted twice in one cycle", bank);

    a_solver_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        solver_use[bank] |-> bank_en[bank] && !bank_we[bank])
    else $error("solver read on bank %0d not served at once", bank);

    a_access_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_en[bank] |-> solver_use[bank] || table_use[bank] || engine_use[bank])
    else $error("bank %0d enabled without a grant", bank);
  end

  // Solver read data, against a shadow of every bank write
  logic [ CorWordWidth-1:0] shadow             [Banks][BankDepth];
  logic                     written            [Banks][BankDepth];
  logic                     solver_known_s1;
  logic                     solver_known_s2;
  logic [ CorWordWidth-1:0] solver_expected_s1;
  logic [ CorWordWidth-1:0] solver_expected_s2;
  logic                     solver_bank;
  logic [BankAddrWidth-1:0] solver_addr;

  assign solver_bank = slv_cor_rd_addr[0];
  assign solver_addr = BankAddrWidth'({slv_cor_rd_line, slv_cor_rd_addr[CorWordAddrWidth-1:1]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int word = 0; word < BankDepth; word++) begin
          written[bank][word] <= 1'b0;
        end
      end
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_en[bank] && bank_we[bank]) begin
          shadow[bank][bank_addr[bank]]  <= bank_wdata[bank];
          written[bank][bank_addr[bank]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solver_known_s1 <= 1'b0;
      solver_known_s2 <= 1'b0;
    end else begin
      solver_known_s1 <= slv_cor_rd_valid && written[solver_bank][solver_addr];
      solver_known_s2 <= solver_known_s1;
    end
  end

  always_ff @(posedge clk) begin
    solver_expected_s1 <= shadow[solver_bank][solver_addr];
    solver_expected_s2 <= solver_expected_s1;
  end

  a_solver_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_known_s2 |-> (cor_slv_rd_data == solver_expected_s2))
  else $error("solver read data wrong two cycles after the request");

  // Table window
  a_table_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctl_cor_tbl_valid
  ) |-> ##[1:TableAckMax] cor_ctl_tbl_ack)
  else $error("table access not acknowledged within %0d cycles", TableAckMax);

  a_table_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n) cor_ctl_tbl_ack |-> ctl_cor_tbl_valid)
  else $error("table acknowledge without a request");

  // A pass never waits for memory work of the line
  a_memory_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start_due |-> !pass_memory_busy)
  else $error("a pass was due while the line's clear or write-back was pending");

endmodule

bind gmb_cor gmb_cor_chk #(
    .NUM_LINES(NUM_LINES),
    .LANES    (LANES)
) u_gmb_cor_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tim_teq_valid    (tim_teq_valid),
    .beat_valid       (u_seq.beat_valid_q),
    .beat_last_slot   (u_seq.beat_last_slot),
    .queue_push       (seq_queue_valid),
    .queue_pop        (u_issue.head_pop),
    .queue_fill       (u_issue.fill_q),
    .issue_item_valid (issue_item_valid),
    .issue_item       (issue_item),
    .read_valid       (u_lanes.shifted_valid_q),
    .read_line        (u_lanes.shifted_line),
    .read_item        (u_lanes.shifted_item),
    .add_valid        (u_lanes.add_valid_q),
    .add_line         (u_lanes.add_line),
    .add_item         (u_lanes.add_item),
    .add_first        (u_lanes.add_first),
    .add_value        (u_lanes.add_value_q),
    .add_acc          (u_lanes.add_acc_q),
    .add_result       (u_lanes.add_result),
    .bank_en          (u_mem.bank_en),
    .bank_we          (u_mem.bank_we),
    .bank_addr        (u_mem.bank_addr),
    .bank_wdata       (u_mem.bank_wdata),
    .solver_use       (u_mem.solver_use),
    .table_use        (u_mem.table_use),
    .engine_use       (u_mem.engine_use),
    .slv_cor_rd_valid (slv_cor_rd_valid),
    .slv_cor_rd_line  (slv_cor_rd_line),
    .slv_cor_rd_addr  (slv_cor_rd_addr),
    .cor_slv_rd_data  (cor_slv_rd_data),
    .ctl_cor_tbl_valid(ctl_cor_tbl_valid),
    .cor_ctl_tbl_ack  (cor_ctl_tbl_ack),
    .pass_start_due   (u_seq.pass_start_due),
    .pass_memory_busy (u_seq.line_wb_busy)
);
