// Saturating event counter, cleared by global reset only

module gmb_ctl_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             increment,
    output logic [WIDTH-1:0] count
);

  logic [WIDTH-1:0] count_q;
  logic             count_full;

  assign count_full = &count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (increment && !count_full) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count = count_q;

endmodule
