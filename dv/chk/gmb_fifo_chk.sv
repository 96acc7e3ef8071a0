// Checker for gmb_fifo

module gmb_fifo_chk #(
    parameter  int unsigned WIDTH     = 8,
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned FillWidth = $clog2(DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 in_valid,
    input logic                 in_ready,
    input logic [    WIDTH-1:0] in_data,
    input logic                 out_valid,
    input logic                 out_ready,
    input logic [    WIDTH-1:0] out_data,
    input logic [FillWidth-1:0] fill
);

  localparam logic [FillWidth-1:0] FullFill = FillWidth'(DEPTH);

  logic                 fifo_push;
  logic                 fifo_pop;
  logic [FillWidth-1:0] fill_expected;

  assign fifo_push = in_valid && in_ready;
  assign fifo_pop = out_valid && out_ready;
  assign fill_expected = fill + FillWidth'(fifo_push) - FillWidth'(fifo_pop);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Status known and in range
  a_status_known :
  assert property (!$isunknown({in_ready, out_valid, fill}));

  // At a depth of 2^k - 1 the fill cannot pass the full count, so the check
  // exists only where it can fail.
  if (DEPTH < (2 ** FillWidth) - 1) begin : g_fill_range
    a_fill_range :
    assert property (fill <= FullFill);
  end

  a_full_refuses_push :
  assert property (fill == FullFill |-> !in_ready);

  a_empty_refuses_pop :
  assert property (fill == '0 |-> !out_valid);

  a_ready_when_not_full :
  assert property (fill != FullFill |-> in_ready);

  a_valid_when_not_empty :
  assert property (fill != '0 |-> out_valid);

  // Fill follows the transfers
  // Each antecedent also takes the sampled reset, because disable iff sees
  // the release before the cycle that started in reset has been judged.
  a_fill_step :
  assert property (rst_n && !flush |=> fill == $past(fill_expected));

  a_flush_empties :
  assert property (rst_n && flush |=> fill == '0);

  // Head held while stalled
  a_head_held :
  assert property (rst_n && out_valid && !out_ready && !flush |=> out_valid && $stable(out_data));

  a_head_known :
  assert property (out_valid |-> !$isunknown(out_data));

  // Order kept, nothing lost or duplicated
  // A copy of the contents follows every push and pop, and the head must
  // always be the oldest word of the copy.
  logic [    WIDTH-1:0] copy_q          [DEPTH];
  logic [FillWidth-1:0] copy_fill_q;
  logic [FillWidth-1:0] copy_write_slot;

  assign copy_write_slot = copy_fill_q - FillWidth'(fifo_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_fill_q <= '0;
    end else if (flush) begin
      copy_fill_q <= '0;
    end else begin
      copy_fill_q <= copy_fill_q + FillWidth'(fifo_push) - FillWidth'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (fifo_push && copy_write_slot == FillWidth'(slot)) begin
        copy_q[slot] <= in_data;
      end else if (fifo_pop && slot + 1 < DEPTH) begin
        copy_q[slot] <= copy_q[slot+1];
      end
    end
  end

  a_copy_fill :
  assert property (fill == copy_fill_q);

  a_head_in_order :
  assert property (out_valid |-> out_data == copy_q[0]);

  // Ends of the range
  c_full :
  cover property (fill == FullFill);

  c_pop_when_full :
  cover property (fill == FullFill && fifo_pop);

endmodule

bind gmb_fifo gmb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_gmb_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .fill     (fill)
);
