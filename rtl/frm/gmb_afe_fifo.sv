// AFE input FIFO

module gmb_afe_fifo
  import gmb_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                                        s_afe_tvalid,
    output logic                                        s_afe_tready,
    input  logic [SamplesPerBeatMax*AfeSampleWidth-1:0] s_afe_tdata,
    input  logic [                       LineWidth-1:0] s_afe_tid,

    output logic                                             afe_tim_valid,
    input  logic                                             tim_afe_ready,
    output logic [        LineWidth-1:0]                     afe_tim_line,
    output logic [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] afe_tim_sample,

    output logic afe_ctl_overrun
);

  localparam int unsigned Depth = 8;
  localparam int unsigned QueueDepth = Depth - 1;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned QueueFillWidth = $clog2(QueueDepth + 1);
  localparam logic [FillWidth-1:0] FullFill = FillWidth'(Depth);

  typedef struct packed {
    logic [LineWidth-1:0]                                    line;
    logic [SAMPLES_PER_BEAT-1:0][AfeSampleWidth-1:0] sample;
  } afe_entry_t;

  afe_entry_t                      fifo_in_entry;
  afe_entry_t                      queue_out_entry;
  afe_entry_t                      head_q;
  logic                            head_valid_q;
  logic                            head_free;
  logic                            bypass;
  logic                            queue_in_valid;
  logic                            queue_in_ready;
  logic                            queue_out_valid;
  logic       [QueueFillWidth-1:0] queue_fill;
  logic       [     FillWidth-1:0] fifo_fill;

  // Beat packing
  // The CPE has a single line, so its beats ignore TID.
  always_comb begin
    fifo_in_entry.line = (NUM_LINES > 1) ? s_afe_tid : '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      fifo_in_entry.sample[s] = s_afe_tdata[s*AfeSampleWidth+:AfeSampleWidth];
    end
  end

  // The head of the FIFO is a register of its own, so the framer sees flops
  // and not the entry select. A beat that finds the FIFO empty goes straight
  // to the head, which keeps the depth and every cycle of the plain FIFO.
  assign head_free = !head_valid_q || tim_afe_ready;
  assign bypass = head_free && !queue_out_valid;
  assign queue_in_valid = s_afe_tvalid && !bypass;

  assign fifo_fill = FillWidth'(queue_fill) + FillWidth'(head_valid_q);

  // Ready is taken low by reset as well as by a full FIFO, so the port
  // refuses transfers in exactly those two cases.
  assign s_afe_tready = rst_n && (fifo_fill != FullFill);

  gmb_fifo #(
      .WIDTH($bits(afe_entry_t)),
      .DEPTH(QueueDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  (fifo_in_entry),
      .out_valid(queue_out_valid),
      .out_ready(head_free),
      .out_data (queue_out_entry),
      .fill     (queue_fill)
  );

  // Head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= queue_out_valid || (s_afe_tvalid && s_afe_tready);
    end
  end

  always_ff @(posedge clk) begin
    if (head_free && queue_out_valid) begin
      head_q <= queue_out_entry;
    end else if (bypass && s_afe_tvalid) begin
      head_q <= fifo_in_entry;
    end
  end

  // Beat unpacking, unused sample slot zero
  assign afe_tim_valid = head_valid_q;

  always_comb begin
    afe_tim_line   = head_q.line;
    afe_tim_sample = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      afe_tim_sample[s] = head_q.sample[s];
    end
  end

  assign afe_ctl_overrun = (fifo_fill == FullFill);

  // The line-card top ties the upper sample slot to zero, and the CPE has no
  // use for TID. The queue's own ready is implied by the total fill.
  logic unused_afe_inputs;
  assign unused_afe_inputs = ^{s_afe_tdata, s_afe_tid, queue_in_ready};

endmodule
