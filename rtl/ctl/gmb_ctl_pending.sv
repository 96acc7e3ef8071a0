// Command pending flag that covers the unit's status latency
//
// The unit raises its own pending flag a cycle or two after our command
// pulse. We hold a flag of our own from the accepted command until the unit's
// flag shows up, the line is soft-reset, or WINDOW cycles have passed, and
// report the OR of both. The window also ends our flag when the unit applies
// the command at once and never shows it as pending.

module gmb_ctl_pending #(
    parameter int unsigned WINDOW = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic command,
    input  logic cancel,
    input  logic unit_pending,
    output logic pending
);

  localparam int unsigned AgeWidth = $clog2(WINDOW);
  localparam logic [AgeWidth-1:0] AgeLast = AgeWidth'(WINDOW - 1);

  logic                own_pending_q;
  logic [AgeWidth-1:0] own_age_q;
  logic                own_clear;

  assign own_clear = cancel || unit_pending || (own_age_q == AgeLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_pending_q <= 1'b0;
    end else if (command) begin
      own_pending_q <= 1'b1;
    end else if (own_pending_q && own_clear) begin
      own_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_age_q <= '0;
    end else if (command) begin
      own_age_q <= '0;
    end else if (own_pending_q && !own_clear) begin
      own_age_q <= own_age_q + 1'b1;
    end
  end

  assign pending = own_pending_q || unit_pending;

endmodule
