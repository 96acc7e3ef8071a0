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
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam logic [FillWidth-1:0] FullFill = FillWidth'(Depth);

  typedef struct packed {
    logic [LineWidth-1:0]                                    line;
    logic [SAMPLES_PER_BEAT-1:0][AfeSampleWidth-1:0] sample;
  } afe_entry_t;

  afe_entry_t                 fifo_in_entry;
  afe_entry_t                 fifo_out_entry;
  logic                       fifo_in_ready;
  logic       [FillWidth-1:0] fifo_fill;

  // Beat packing
  // The CPE has a single line, so its beats ignore TID.
  always_comb begin
    fifo_in_entry.line = (NUM_LINES > 1) ? s_afe_tid : '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      fifo_in_entry.sample[s] = s_afe_tdata[s*AfeSampleWidth+:AfeSampleWidth];
    end
  end

  // Ready is taken low by reset as well as by a full FIFO, so the port
  // refuses transfers in exactly those two cases.
  assign s_afe_tready = rst_n && fifo_in_ready;

  gmb_fifo #(
      .WIDTH($bits(afe_entry_t)),
      .DEPTH(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s_afe_tvalid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_entry),
      .out_valid(afe_tim_valid),
      .out_ready(tim_afe_ready),
      .out_data (fifo_out_entry),
      .fill     (fifo_fill)
  );

  // Beat unpacking, unused sample slot zero
  always_comb begin
    afe_tim_line   = fifo_out_entry.line;
    afe_tim_sample = '0;
    for (int s = 0; s < SAMPLES_PER_BEAT; s++) begin
      afe_tim_sample[s] = fifo_out_entry.sample[s];
    end
  end

  assign afe_ctl_overrun = (fifo_fill == FullFill);

  // The line-card top ties the upper sample slot to zero, and the CPE has no
  // use for TID.
  logic unused_afe_inputs;
  assign unused_afe_inputs = ^{s_afe_tdata, s_afe_tid};

endmodule
