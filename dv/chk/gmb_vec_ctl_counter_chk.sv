// Checker for gmb_vec_ctl_counter

module gmb_vec_ctl_counter_chk #(
    parameter int unsigned WIDTH      = 16,
    parameter int unsigned STEP_WIDTH = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [STEP_WIDTH-1:0] increment,
    input logic                  clear,
    input logic [     WIDTH-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count known after reset
  a_count_known :
  assert property (!$isunknown(count));

  // Never wraps: without a clear the count only grows, and stops at full
  a_no_wrap :
  assert property (rst_n && !clear |=> count >= $past(count));

  a_full_holds :
  assert property (rst_n && !clear && count == '1 |=> count == '1);

  a_clear_wins :
  assert property (rst_n && clear |=> count == '0);

  // Exact step below full
  logic [WIDTH:0] count_sum;

  assign count_sum = {1'b0, count} + (WIDTH + 1)'(increment);

  a_step :
  assert property (rst_n && !clear && !count_sum[WIDTH] |=> count == $past(count_sum[WIDTH-1:0]));

  a_step_saturates :
  assert property (rst_n && !clear && count_sum[WIDTH] |=> count == '1);

  c_saturated :
  cover property (count == '1 && |increment);

endmodule

bind gmb_vec_ctl_counter gmb_vec_ctl_counter_chk #(
    .WIDTH     (WIDTH),
    .STEP_WIDTH(STEP_WIDTH)
) u_gmb_vec_ctl_counter_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .increment(increment),
    .clear    (clear),
    .count    (count)
);
