// Global registers, framing counters and the interrupt output

module gmb_ctl_global
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned LOG2N_MAX        = 14,
    parameter int unsigned SAMPLES_PER_BEAT = 2
) (
    input logic clk,
    input logic rst_n,

    input  ctl_reg_access_t apb_reg_access,
    input  logic            apb_global_reg_valid,
    output ctl_reg_rsp_t    global_apb_rsp,

    input gmb_feq_event_t                 feq_ctl_event,
    input logic                           afe_ctl_overrun,
    input logic           [NUM_LINES-1:0] line_irq_pending,

    output logic irq
);

  localparam logic [ApbDataWidth-1:0] BuildValue =
      (ApbDataWidth'(BuildLinesWidth'(NUM_LINES)) << BuildLinesLow) |
      (ApbDataWidth'(Log2nWidth'(LOG2N_MAX)) << BuildLog2nLow) |
      (ApbDataWidth'(BuildSamplesWidth'(SAMPLES_PER_BEAT)) << BuildSamplesLow);

  logic                      selected;
  logic                      write_request;
  logic                      write_accept;
  logic                      refused;
  logic [  ApbDataWidth-1:0] rdata;
  logic [  ApbDataWidth-1:0] scratch_q;
  logic [GlobalIrqWidth-1:0] irq_event;
  logic [GlobalIrqWidth-1:0] irq_status;
  logic [GlobalIrqWidth-1:0] irq_enable;
  logic                      global_irq_pending;
  logic [      LinesMax-1:0] irq_lines;
  logic                      irq_q;

  logic [  CounterWidth-1:0] desc_skipped_count;
  logic [  CounterWidth-1:0] sym_unmatched_count;
  logic [  CounterWidth-1:0] sym_short_count;
  logic [  CounterWidth-1:0] sym_long_count;
  logic [  CounterWidth-1:0] rec_missing_count;
  logic [  CounterWidth-1:0] afe_overrun_count;

  // Access decode
  assign selected = apb_global_reg_valid;
  assign write_request = selected && apb_reg_access.write;
  assign write_accept = write_request && !refused;

  always_comb begin
    refused = 1'b0;
    if (write_request) begin
      unique case (apb_reg_access.reg_offset)
        RegScratch, RegGlobalIrqStatus, RegGlobalIrqEnable: refused = 1'b0;
        default: refused = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
    end else if (write_accept && (apb_reg_access.reg_offset == RegScratch)) begin
      scratch_q <= strobe_merge(scratch_q, apb_reg_access.wdata, apb_reg_access.strb);
    end
  end

  // Interrupts
  always_comb begin
    irq_event                        = '0;
    irq_event[GlobalIrqAfeOverrun]   = afe_ctl_overrun;
    irq_event[GlobalIrqDescSkipped]  = feq_ctl_event.desc_skipped;
    irq_event[GlobalIrqSymUnmatched] = feq_ctl_event.sym_unmatched;
    irq_event[GlobalIrqSymShort]     = feq_ctl_event.sym_short;
    irq_event[GlobalIrqSymLong]      = feq_ctl_event.sym_long;
    irq_event[GlobalIrqRecMissing]   = feq_ctl_event.rec_missing;
  end

  gmb_ctl_irq #(
      .WIDTH(GlobalIrqWidth)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .irq_event   (irq_event),
      .status_write(write_accept && (apb_reg_access.reg_offset == RegGlobalIrqStatus)),
      .enable_write(write_accept && (apb_reg_access.reg_offset == RegGlobalIrqEnable)),
      .wdata       (apb_reg_access.wdata),
      .strb        (apb_reg_access.strb),
      .status      (irq_status),
      .enable      (irq_enable),
      .pending     (global_irq_pending)
  );

  assign irq_lines = LinesMax'(line_irq_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= global_irq_pending || (|line_irq_pending);
    end
  end

  assign irq = irq_q;

  // Counters
  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_desc_skipped_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(feq_ctl_event.desc_skipped),
      .count    (desc_skipped_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_sym_unmatched_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(feq_ctl_event.sym_unmatched),
      .count    (sym_unmatched_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_sym_short_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(feq_ctl_event.sym_short),
      .count    (sym_short_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_sym_long_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(feq_ctl_event.sym_long),
      .count    (sym_long_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_rec_missing_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(feq_ctl_event.rec_missing),
      .count    (rec_missing_count)
  );

  gmb_ctl_counter #(
      .WIDTH(CounterWidth)
  ) u_afe_overrun_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(afe_ctl_overrun),
      .count    (afe_overrun_count)
  );

  // Read data
  always_comb begin
    unique case (apb_reg_access.reg_offset)
      RegId: rdata = IdValue;
      RegBuild: rdata = BuildValue;
      RegScratch: rdata = scratch_q;
      RegGlobalIrqStatus: rdata = ApbDataWidth'(irq_status);
      RegGlobalIrqEnable: rdata = ApbDataWidth'(irq_enable);
      RegIrqLines: rdata = ApbDataWidth'(irq_lines);
      RegDescSkippedCount: rdata = desc_skipped_count;
      RegSymUnmatchedCount: rdata = sym_unmatched_count;
      RegSymShortCount: rdata = sym_short_count;
      RegSymLongCount: rdata = sym_long_count;
      RegRecMissingCount: rdata = rec_missing_count;
      RegAfeOverrunCount: rdata = afe_overrun_count;
      default: rdata = '0;
    endcase
  end

  assign global_apb_rsp.rdata   = (selected && !apb_reg_access.write) ? rdata : '0;
  assign global_apb_rsp.refused = refused;

endmodule
