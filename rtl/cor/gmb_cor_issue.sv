// Correlator issue stage: record queue, feed history and lane operands
//
// Each record of a running pass is worked as five items of eight lags, and
// each lane group takes one item per cycle. With two groups, the second may
// start the next record in the cycle the head record finishes, as long as the
// two records belong to different lines. A record leaves the queue when its
// last item issues, and only then is its feed value pushed into its line's
// history, so every item of a record sees the same history.

module gmb_cor_issue
  import gmb_pkg::*;
  import gmb_cor_pkg::*;
#(
    parameter  int unsigned NUM_LINES = 1,
    parameter  int unsigned LANES     = 8,
    localparam int unsigned Groups    = LANES / CorLanesPerGroup
) (
    input logic clk,
    input logic rst_n,

    input logic       seq_queue_valid,
    input cor_entry_t seq_queue_entry,

    output logic        [Groups-1:0] issue_item_valid,
    output cor_item_t   [Groups-1:0] issue_item,
    output logic                     issue_marker_valid,
    output cor_marker_t              issue_marker
);

  localparam int unsigned PtrWidth = $clog2(CorQueueDepth);
  localparam logic [CorItemWidth-1:0] LastItem = CorItemWidth'(CorItemsPerSample - 1);
  localparam int unsigned HistoryIndexWidth = $clog2(CorHistory);
  localparam int unsigned HistorySlots = 1 << HistoryIndexWidth;

  cor_entry_t queue_q[CorQueueDepth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CorQueueFillWidth-1:0] fill_q;

  logic [NUM_LINES-1:0][CorHistory-1:0][AfeSampleWidth-1:0] history_q;

  cor_entry_t head;
  cor_entry_t next;
  logic head_valid;
  logic next_valid;
  logic [CorItemWidth-1:0] item_count_q;
  logic [CorItemWidth-1:0] item_count_next;
  logic head_pop;
  logic next_started;

  logic [Groups-1:0] group_valid;
  cor_entry_t [Groups-1:0] group_entry;
  logic [Groups-1:0][CorItemWidth-1:0] group_item;

  // Lane operands of one item
  function automatic cor_item_t make_item(
      input cor_entry_t entry, input logic [CorItemWidth-1:0] item,
      input logic [NUM_LINES-1:0][CorHistory-1:0][AfeSampleWidth-1:0] history);
    cor_item_t                                          result;
    logic        [ CorLagWidth-1:0]                     lag;
    int unsigned                                        position;
    logic        [HistorySlots-1:0][AfeSampleWidth-1:0] line_history;

    // The top slot stays zero and is never selected. It only lets a full-width
    // index address the history.
    line_history = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      line_history[CorHistory-1:0] = line_history[CorHistory-1:0] |
          ({(CorHistory * AfeSampleWidth) {entry.record.line == LineWidth'(line)}} &
           history[line]);
    end

    result         = '0;
    result.line    = entry.record.line;
    result.job     = entry.record.job;
    result.item    = item;
    result.first   = entry.record.first;
    result.shift   = entry.record.shift;
    result.current = entry.current;
    for (int lane = 0; lane < CorLanesPerGroup; lane++) begin
      lag = CorLagWidth'(32'(item) * CorLanesPerGroup + lane);
      position = 32'(entry.record.base_group) * CorLags + 32'(lag);
      result.enable[lane] = entry.record.run && (lag >= entry.record.lag_low) &&
          (lag < entry.record.lag_high);
      if (position == 0) begin
        result.window[lane] = entry.feed;
      end else if (position <= CorHistory) begin
        result.window[lane] = line_history[HistoryIndexWidth'(position-1)];
      end else begin
        result.window[lane] = '0;
      end
    end
    return result;
  endfunction

  // Queue
  // The sequencer never waits, so the queue has no ready. The checker proves
  // that it never overflows at the contracted input rate.
  always_ff @(posedge clk) begin
    if (seq_queue_valid) begin
      queue_q[write_ptr_q] <= seq_queue_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (seq_queue_valid) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (head_pop) begin
      read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (seq_queue_valid != head_pop) begin
      fill_q <= seq_queue_valid ? fill_q + 1'b1 : fill_q - 1'b1;
    end
  end

  assign head_valid = (fill_q != '0);
  assign next_valid = (fill_q > CorQueueFillWidth'(1));
  assign head = queue_q[read_ptr_q];
  assign next = queue_q[read_ptr_q+1'b1];

  // Item selection
  always_comb begin
    group_valid     = '0;
    group_entry     = '0;
    group_item      = '0;
    head_pop        = 1'b0;
    next_started    = 1'b0;
    item_count_next = item_count_q;

    if (head_valid) begin
      group_entry[0] = head;
      group_item[0]  = item_count_q;
      if (head.record.run) begin
        group_valid[0] = 1'b1;
        head_pop       = (item_count_q == LastItem);
      end else begin
        head_pop = 1'b1;
      end
    end

    if (Groups > 1) begin
      if (head_valid && head.record.run && (item_count_q != LastItem)) begin
        group_valid[Groups-1] = 1'b1;
        group_entry[Groups-1] = head;
        group_item[Groups-1]  = item_count_q + 1'b1;
        head_pop              = (item_count_q + 1'b1 == LastItem);
      end else if (head_pop && next_valid && next.record.run &&
                   (next.record.line != head.record.line)) begin
        group_valid[Groups-1] = 1'b1;
        group_entry[Groups-1] = next;
        group_item[Groups-1]  = '0;
        next_started          = 1'b1;
      end
    end

    if (head_pop) begin
      item_count_next = next_started ? CorItemWidth'(1) : '0;
    end else if (head_valid && head.record.run) begin
      item_count_next = item_count_q + CorItemWidth'(Groups);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_count_q <= '0;
    end else begin
      item_count_q <= item_count_next;
    end
  end

  // Feed history, shifted when a record leaves
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_history
    always_ff @(posedge clk) begin
      if (head_pop && (head.record.line == LineWidth'(line))) begin
        history_q[line][0] <= head.feed;
        for (int depth = 1; depth < CorHistory; depth++) begin
          history_q[line][depth] <= history_q[line][depth-1];
        end
      end
    end
  end

  // Operand registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_item_valid   <= '0;
      issue_marker_valid <= 1'b0;
    end else begin
      issue_item_valid   <= group_valid;
      issue_marker_valid <= head_pop && head.record.dump;
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : g_operands
    always_ff @(posedge clk) begin
      if (group_valid[group]) begin
        issue_item[group] <= make_item(group_entry[group], group_item[group], history_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head.record.dump) begin
      issue_marker.line <= head.record.line;
      issue_marker.job  <= head.record.job;
      issue_marker.pass <= head.record.dump_pass;
    end
  end

endmodule
