// Saturating event counter, cleared by a register write

module gmb_vec_ctl_counter #(
    parameter int unsigned WIDTH      = 16,
    parameter int unsigned STEP_WIDTH = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [STEP_WIDTH-1:0] increment,
    input  logic                  clear,
    output logic [     WIDTH-1:0] count
);

  logic [WIDTH-1:0] count_q;
  logic [  WIDTH:0] count_sum;

  assign count_sum = {1'b0, count_q} + (WIDTH + 1)'(increment);

  // A clear in the cycle of an event wins, so the counter reads 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (|increment) begin
      count_q <= count_sum[WIDTH] ? '1 : count_sum[WIDTH-1:0];
    end
  end

  assign count = count_q;

endmodule
