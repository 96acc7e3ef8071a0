// Proof harness for the framer buffer commit queue

module gmb_frm_queue_formal
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter  int unsigned NUM_LINES  = 2,
    localparam int unsigned QueueDepth = CommittedMax * NUM_LINES,
    localparam int unsigned FillWidth  = $clog2(QueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    // Abstract write side
    input logic      [NUM_LINES-1:0] admit,
    input logic                      wr_que_busy,
    input logic                      wr_que_commit_valid,
    input gmb_desc_t                 wr_que_commit_desc,

    input logic             rd_que_pop,
    input logic             rd_que_start,
    input gmb_buf_release_t rd_que_sent,

    input logic token_pick
);

  logic      [NUM_LINES-1:0]               que_wr_full;
  logic                                    que_rd_head_valid;
  gmb_desc_t                               que_rd_head;
  logic      [NUM_LINES-1:0]               que_ctl_ref_pending;
  logic      [NUM_LINES-1:0][SeqWidth-1:0] que_ctl_ref_count;
  logic      [NUM_LINES-1:0]               open_q;

  gmb_frm_buffer_queue #(
      .NUM_LINES(NUM_LINES)
  ) u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_line_cmd       (ctl_line_cmd),
      .tim_ctl_status     (tim_ctl_status),
      .wr_que_open        (open_q),
      .wr_que_busy        (wr_que_busy),
      .wr_que_commit_valid(wr_que_commit_valid),
      .wr_que_commit_desc (wr_que_commit_desc),
      .que_wr_full        (que_wr_full),
      .que_rd_head_valid  (que_rd_head_valid),
      .que_rd_head        (que_rd_head),
      .rd_que_pop         (rd_que_pop),
      .rd_que_start       (rd_que_start),
      .rd_que_sent        (rd_que_sent),
      .que_ctl_ref_pending(que_ctl_ref_pending),
      .que_ctl_ref_count  (que_ctl_ref_count)
  );

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // Write side
  // A symbol opens at its first kept sample when the line has room for one
  // more committed symbol, and commits at its last. Both happen on a sample,
  // so the write side is busy then. A soft reset abandons an open symbol.
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_write
    logic commit_here;

    assign commit_here = wr_que_commit_valid && (wr_que_commit_desc.line == LineWidth'(l));

    always_comb begin
      if (admit[l]) begin
        assume (wr_que_busy && !open_q[l] && !que_wr_full[l] && !ctl_line_cmd[l].soft_reset);
      end
      if (commit_here) begin
        assume (open_q[l] && !admit[l] && !ctl_line_cmd[l].soft_reset);
      end

      // Control refuses a second reference send while one is pending
      if (ctl_line_cmd[l].ref_send) begin
        assume (!que_ctl_ref_pending[l] && !ctl_line_cmd[l].soft_reset);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[l] <= 1'b0;
      end else if (admit[l]) begin
        open_q[l] <= 1'b1;
      end else if (commit_here || ctl_line_cmd[l].soft_reset) begin
        open_q[l] <= 1'b0;
      end
    end
  end

  // The read side pops only a valid head
  always_comb begin
    if (rd_que_pop) begin
      assume (que_rd_head_valid);
    end
    if (wr_que_commit_valid) begin
      assume (wr_que_busy && !wr_que_commit_desc.tag.ref_sym &&
              32'(wr_que_commit_desc.line) < NUM_LINES);
    end
  end

  logic      push;
  gmb_desc_t push_desc;
  logic      pop;

  assign push      = u_queue.push_valid && u_queue.push_ready;
  assign push_desc = u_queue.push_desc;
  assign pop       = rd_que_pop && que_rd_head_valid;

  // Per-line counts against the queue
  logic [FillWidth-1:0] count_sum;

  always_comb begin
    count_sum = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      count_sum = count_sum + FillWidth'(u_queue.count_q[l]);
    end
  end

  // Reference sends owed
  logic [NUM_LINES-1:0] ref_owed_q;

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_ref
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_owed_q[l] <= 1'b0;
      end else if (ctl_line_cmd[l].ref_send) begin
        ref_owed_q[l] <= 1'b1;
      end else if (u_queue.ref_push[l] || ctl_line_cmd[l].soft_reset) begin
        ref_owed_q[l] <= 1'b0;
      end
    end
  end

  // Tracked committed symbol
  logic                      token_valid_q;
  gmb_desc_t                 token_desc_q;
  logic      [FillWidth-1:0] token_ahead_q;
  logic                      token_pop;

  assign token_pop = token_valid_q && pop && (token_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_ahead_q <= '0;
    end else if (token_pop) begin
      token_valid_q <= 1'b0;
    end else if (!token_valid_q && push && token_pick) begin
      token_valid_q <= 1'b1;
      token_ahead_q <= u_queue.queue_fill - FillWidth'(pop);
    end else if (token_valid_q && pop) begin
      token_ahead_q <= token_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!token_valid_q && push && token_pick) begin
      token_desc_q <= push_desc;
    end
  end

  // Queue contents by line
  // These invariants make the proof inductive: each line's count is the
  // number of its entries between the read pointer and the fill, and the
  // tracked symbol sits where the token says.
  localparam int unsigned PointerWidth = $clog2(QueueDepth);

  logic      [PointerWidth-1:0]                     read_ptr;
  logic      [PointerWidth-1:0]                     write_ptr;
  logic      [   NUM_LINES-1:0][CommittedWidth-1:0] entries;

  gmb_desc_t                                        queue_entry[QueueDepth];

  assign read_ptr  = u_queue.u_commit_fifo.fifo_read_ptr_q;
  assign write_ptr = u_queue.u_commit_fifo.fifo_write_ptr_q;

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_entry
    assign queue_entry[slot] = u_queue.u_commit_fifo.fifo_entry_q[slot];
  end

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      entries[l] = '0;
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (FillWidth'(slot) < u_queue.queue_fill &&
            queue_entry[PointerWidth'(read_ptr + PointerWidth'(slot))].line == LineWidth'(l)) begin
          entries[l] = entries[l] + 1'b1;
        end
      end
    end
  end

  logic [FillWidth-1:0] entries_total;

  always_comb begin
    entries_total = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      entries_total = entries_total + FillWidth'(entries[l]);
    end
  end

  a_entries_total :
  assert property (@(posedge clk) !rst_n || entries_total == u_queue.queue_fill);

  a_pointers :
  assert property (@(posedge clk) !rst_n ||
      write_ptr == PointerWidth'(read_ptr + PointerWidth'(u_queue.queue_fill)));

  a_token_entry :
  assert property (@(posedge clk) !rst_n || !token_valid_q ||
      queue_entry[PointerWidth'(read_ptr + PointerWidth'(token_ahead_q))] == token_desc_q);

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_entries
    a_count_entries :
    assert property (@(posedge clk) !rst_n || u_queue.count_q[l] == entries[l]);

    a_ref_wait :
    assert property (@(posedge clk) !rst_n || u_queue.ref_wait_q[l] == ref_owed_q[l]);

    a_ref_desc :
    assert property (@(posedge clk) !rst_n || !u_queue.ref_wait_q[l] ||
        (u_queue.ref_desc_q[l].line == LineWidth'(l) && u_queue.ref_desc_q[l].tag.ref_sym));
  end

  // Every commit and reference enters the queue
  a_push_taken :
  assert property (@(posedge clk) !rst_n || !u_queue.push_valid || u_queue.push_ready);

  a_one_push :
  assert property (@(posedge clk) !rst_n || !(wr_que_commit_valid && u_queue.ref_push != '0));

  // No line goes past its committed limit, and the counts add up to the queue
  a_count_sum :
  assert property (@(posedge clk) !rst_n || count_sum == u_queue.queue_fill);

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line_checks
    a_count_limit :
    assert property (@(posedge clk) !rst_n ||
        32'(u_queue.count_q[l]) + 32'(open_q[l]) <= CommittedMax);

    a_ref_once :
    assert property (@(posedge clk) !rst_n || !u_queue.ref_push[l] || ref_owed_q[l]);

    a_ref_line :
    assert property (@(posedge clk) !rst_n || !u_queue.ref_push[l] ||
        (push_desc.line == LineWidth'(l) && push_desc.tag.ref_sym));
  end

  // Each committed symbol leaves once, in commit order
  a_token_inside :
  assert property (@(posedge clk) !rst_n || !token_valid_q || token_ahead_q < u_queue.queue_fill);

  a_token_data :
  assert property (@(posedge clk) !rst_n || !token_pop || que_rd_head == token_desc_q);

endmodule
