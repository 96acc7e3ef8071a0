// Framer buffer commit queue and reference send requests
//
// One FIFO holds every line's committed symbols in commit order. Data commits
// go in at once, and a reference send waits for a cycle without a sample and
// for room under the line's limit of waiting symbols, counting an open symbol
// as waiting. Each line's count covers its entries in the FIFO, so the FIFO,
// sized for the limit on every line, never fills.

module gmb_frm_buffer_queue
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    // Write side
    input  logic      [NUM_LINES-1:0] wr_que_open,
    input  logic                      wr_que_busy,
    input  logic                      wr_que_commit_valid,
    input  gmb_desc_t                 wr_que_commit_desc,
    output logic      [NUM_LINES-1:0] que_wr_full,

    // Read side
    output logic             que_rd_head_valid,
    output gmb_desc_t        que_rd_head,
    input  logic             rd_que_pop,
    input  logic             rd_que_start,
    input  gmb_buf_release_t rd_que_sent,

    // Control
    output logic [NUM_LINES-1:0]               que_ctl_ref_pending,
    output logic [NUM_LINES-1:0][SeqWidth-1:0] que_ctl_ref_count
);

  localparam int unsigned QueueDepth = CommittedMax * NUM_LINES;
  localparam int unsigned QueueFillWidth = $clog2(QueueDepth + 1);
  localparam logic [CommittedWidth-1:0] CountFull = CommittedWidth'(CommittedMax);
  localparam logic [CommittedWidth-1:0] CountLastFree = CommittedWidth'(CommittedMax - 1);

  logic      [     NUM_LINES-1:0]                     ref_wait_q;
  logic      [     NUM_LINES-1:0]                     ref_pending_q;
  logic      [     NUM_LINES-1:0]                     ref_sending_q;
  logic      [     NUM_LINES-1:0][      SeqWidth-1:0] ref_count_q;
  gmb_desc_t [     NUM_LINES-1:0]                     ref_desc_q;
  logic      [     NUM_LINES-1:0][CommittedWidth-1:0] count_q;

  logic      [     NUM_LINES-1:0]                     ref_ready;
  logic      [     NUM_LINES-1:0]                     ref_push;
  gmb_desc_t                                          ref_push_desc;
  logic                                               push_valid;
  gmb_desc_t                                          push_desc;
  logic                                               push_ready;
  logic                                               head_ref;
  logic      [     LineWidth-1:0]                     head_line;
  logic      [QueueFillWidth-1:0]                     queue_fill;

  // Reference push, lowest line first
  // Samples and reference pushes take turns, because a sample can commit a
  // symbol or open one that the reference must leave room for.
  always_comb begin
    ref_push      = '0;
    ref_push_desc = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (ref_ready[l] && !wr_que_busy && ref_push == '0) begin
        ref_push[l]   = 1'b1;
        ref_push_desc = ref_desc_q[l];
      end
    end
  end

  assign push_valid = wr_que_commit_valid || (ref_push != '0);
  assign push_desc  = wr_que_commit_valid ? wr_que_commit_desc : ref_push_desc;

  gmb_fifo #(
      .WIDTH($bits(gmb_desc_t)),
      .DEPTH(QueueDepth)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_desc),
      .out_valid(que_rd_head_valid),
      .out_ready(rd_que_pop),
      .out_data (que_rd_head),
      .fill     (queue_fill)
  );

  assign head_ref  = que_rd_head.tag.ref_sym;
  assign head_line = que_rd_head.line;

  // Per-line counts and reference state
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    logic                      soft_reset;
    logic                      ref_command;
    logic                      data_push;
    logic                      ref_started;
    logic                      ref_sent;
    logic                      ref_cancel;
    logic                      sent_here;
    logic                      popped_here;
    logic [CommittedWidth-1:0] count_next;

    assign soft_reset = ctl_line_cmd[l].soft_reset;
    assign ref_command = ctl_line_cmd[l].ref_send;
    assign data_push = wr_que_commit_valid && (wr_que_commit_desc.line == LineWidth'(l));
    assign ref_started = rd_que_start && head_ref && (head_line == LineWidth'(l));
    assign sent_here = rd_que_sent.valid && (rd_que_sent.line == LineWidth'(l));
    assign popped_here = rd_que_pop && (head_line == LineWidth'(l));
    assign ref_sent = sent_here && rd_que_sent.ref_sym;
    assign ref_cancel = soft_reset && !ref_sending_q[l];

    // An open symbol already holds a place, so the reference needs one more
    assign ref_ready[l] = ref_wait_q[l] && !soft_reset
        && (count_q[l] < CountLastFree || (count_q[l] == CountLastFree && !wr_que_open[l]));

    assign que_wr_full[l] = (count_q[l] >= CountFull);

    assign count_next = count_q[l]
        + CommittedWidth'(data_push || ref_push[l])
        - CommittedWidth'(popped_here);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[l] <= '0;
      end else if (data_push || ref_push[l] || popped_here) begin
        count_q[l] <= count_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_wait_q[l] <= 1'b0;
      end else if (ref_command) begin
        ref_wait_q[l] <= 1'b1;
      end else if (ref_push[l] || soft_reset) begin
        ref_wait_q[l] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_pending_q[l] <= 1'b0;
      end else if (ref_command) begin
        ref_pending_q[l] <= 1'b1;
      end else if (ref_sent || ref_cancel) begin
        ref_pending_q[l] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_sending_q[l] <= 1'b0;
      end else if (ref_started) begin
        ref_sending_q[l] <= 1'b1;
      end else if (ref_sent) begin
        ref_sending_q[l] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_count_q[l] <= '0;
      end else if (ref_command) begin
        ref_count_q[l] <= ref_count_q[l] + 1'b1;
      end
    end

    // The reference takes the line's frame and generation at the command
    always_ff @(posedge clk) begin
      if (ref_command) begin
        ref_desc_q[l] <= '{
            line: LineWidth'(l),
            log2n: tim_ctl_status[l].log2n,
            epoch: tim_ctl_status[l].epoch,
            tag: '{ref_sym: 1'b1, gen: tim_ctl_status[l].gen, seq: ref_count_q[l]}
        };
      end
    end
  end

  assign que_ctl_ref_pending = ref_pending_q;
  assign que_ctl_ref_count   = ref_count_q;

  // Fields that other units act on, and the FIFO status, which only the
  // checker needs
  logic unused_line_fields;
  assign unused_line_fields = ^{ctl_line_cmd, tim_ctl_status, push_ready, queue_fill, rd_que_sent};

endmodule
