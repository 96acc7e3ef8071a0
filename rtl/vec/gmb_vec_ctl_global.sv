// Global registers, report counters and the interrupt output

module gmb_vec_ctl_global
  import gmb_vec_pkg::*;
  import gmb_vec_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  gmb_vec_ctl_access_t apb_access,
    input  logic                apb_global_valid,
    output gmb_vec_ctl_rsp_t    global_apb_rsp,

    input logic                [VecApbDataWidth-1:0] irq_event,
    input logic                [IrqStatus2Width-1:0] irq_event2,
    input gmb_vec_upd_events_t                       upd_ctl_events,

    output logic irq
);

  localparam int unsigned TallyWidth = $clog2(VecLines + 1);
  localparam int unsigned Counters = 7;
  localparam int unsigned CounterApplied = 0;
  localparam int unsigned CounterDropAge = 1;
  localparam int unsigned CounterDropAdapt = 2;
  localparam int unsigned CounterDropIncomplete = 3;
  localparam int unsigned CounterDropBand = 4;
  localparam int unsigned CounterSyncSkip = 5;
  localparam int unsigned CounterSyncDone = 6;

  logic                                            mapped;
  logic                                            writable;
  logic                                            write_accept;
  logic                                            access_error;
  logic [VecApbDataWidth-1:0]                      rdata;
  logic [VecApbDataWidth-1:0]                      irq_status_q;
  logic [VecApbDataWidth-1:0]                      irq_enable_q;
  logic [IrqStatus2Width-1:0]                      irq_status2_q;
  logic [IrqStatus2Width-1:0]                      irq_enable2_q;
  logic [VecApbDataWidth-1:0]                      irq_clear;
  logic [IrqStatus2Width-1:0]                      irq_clear2;
  logic [       Counters-1:0]                      counter_clear;
  logic [       Counters-1:0][     TallyWidth-1:0] counter_step;
  logic [       Counters-1:0][VecCounterWidth-1:0] counter_value;

  function automatic logic [TallyWidth-1:0] tally(input gmb_vec_mask_t mask);
    logic [TallyWidth-1:0] total;
    total = '0;
    for (int unsigned line = 0; line < VecLines; line++) begin
      total = total + TallyWidth'(mask[line]);
    end
    return total;
  endfunction

  // Decode
  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    rdata    = '0;
    unique case (apb_access.offset)
      RegId: begin
        writable = 1'b0;
        rdata    = VecIdValue;
      end
      RegIrqStatus:         rdata = irq_status_q;
      RegIrqEnable:         rdata = irq_enable_q;
      RegIrqStatus2:        rdata = VecApbDataWidth'(irq_status2_q);
      RegIrqEnable2:        rdata = VecApbDataWidth'(irq_enable2_q);
      RegErrApplied:        rdata = VecApbDataWidth'(counter_value[CounterApplied]);
      RegErrDropAge:        rdata = VecApbDataWidth'(counter_value[CounterDropAge]);
      RegErrDropAdapt:      rdata = VecApbDataWidth'(counter_value[CounterDropAdapt]);
      RegErrDropIncomplete: rdata = VecApbDataWidth'(counter_value[CounterDropIncomplete]);
      RegErrDropBand:       rdata = VecApbDataWidth'(counter_value[CounterDropBand]);
      RegUsSyncSkip:        rdata = VecApbDataWidth'(counter_value[CounterSyncSkip]);
      RegUsSyncDone:        rdata = VecApbDataWidth'(counter_value[CounterSyncDone]);
      default:              mapped = 1'b0;
    endcase
  end

  assign access_error = !mapped || (apb_access.write && (!writable || !apb_access.strb_full));
  assign write_accept = apb_global_valid && apb_access.write && !access_error;

  assign global_apb_rsp.ready = 1'b1;
  assign global_apb_rsp.error = access_error;
  assign global_apb_rsp.rdata = rdata;

  // Interrupt status and enable
  // An event in the cycle of the clearing write sets its bit again.
  assign irq_clear = (write_accept && apb_access.offset == RegIrqStatus) ? apb_access.wdata : '0;
  assign irq_clear2 = (write_accept && apb_access.offset == RegIrqStatus2) ?
      apb_access.wdata[IrqStatus2Width-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q  <= '0;
      irq_status2_q <= '0;
    end else begin
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_event;
      irq_status2_q <= (irq_status2_q & ~irq_clear2) | irq_event2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_accept && apb_access.offset == RegIrqEnable) begin
      irq_enable_q <= apb_access.wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable2_q <= '0;
    end else if (write_accept && apb_access.offset == RegIrqEnable2) begin
      irq_enable2_q <= apb_access.wdata[IrqStatus2Width-1:0];
    end
  end

  assign irq = |(irq_status_q & irq_enable_q) || |(irq_status2_q & irq_enable2_q);

  // Report and sync counters
  // Several lines can report in one cycle, so each counter adds the number
  // of lines that pulsed.
  assign counter_step[CounterApplied] = tally(upd_ctl_events.applied);
  assign counter_step[CounterDropAge] = tally(upd_ctl_events.drop_age);
  assign counter_step[CounterDropAdapt] = tally(upd_ctl_events.drop_adapt);
  assign counter_step[CounterDropIncomplete] = tally(upd_ctl_events.drop_incomplete);
  assign counter_step[CounterDropBand] = tally(upd_ctl_events.drop_band);
  assign counter_step[CounterSyncSkip] = TallyWidth'(upd_ctl_events.sync_skip);
  assign counter_step[CounterSyncDone] = TallyWidth'(upd_ctl_events.sync_done);

  assign counter_clear[CounterApplied] = write_accept && apb_access.offset == RegErrApplied;
  assign counter_clear[CounterDropAge] = write_accept && apb_access.offset == RegErrDropAge;
  assign counter_clear[CounterDropAdapt] = write_accept && apb_access.offset == RegErrDropAdapt;
  assign counter_clear[CounterDropIncomplete] = write_accept &&
      apb_access.offset == RegErrDropIncomplete;
  assign counter_clear[CounterDropBand] = write_accept && apb_access.offset == RegErrDropBand;
  assign counter_clear[CounterSyncSkip] = write_accept && apb_access.offset == RegUsSyncSkip;
  assign counter_clear[CounterSyncDone] = write_accept && apb_access.offset == RegUsSyncDone;

  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    gmb_vec_ctl_counter #(
        .WIDTH     (VecCounterWidth),
        .STEP_WIDTH(TallyWidth)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(counter_step[counter]),
        .clear    (counter_clear[counter]),
        .count    (counter_value[counter])
    );
  end

endmodule
