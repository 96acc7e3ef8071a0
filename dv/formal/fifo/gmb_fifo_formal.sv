// Proof harness for gmb_fifo

module gmb_fifo_formal #(
    parameter  int unsigned WIDTH     = 4,
    parameter  int unsigned DEPTH     = 3,
    localparam int unsigned FillWidth = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             token_pick
);

  localparam logic [FillWidth-1:0] FullFill = FillWidth'(DEPTH);

  logic                 in_ready;
  logic                 out_valid;
  logic [    WIDTH-1:0] out_data;
  logic [FillWidth-1:0] fill;

  gmb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .fill     (fill)
  );

  // Start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Expected fill
  logic [FillWidth-1:0] model_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fill_q <= '0;
    end else if (flush) begin
      model_fill_q <= '0;
    end else begin
      model_fill_q <= model_fill_q + FillWidth'(push) - FillWidth'(pop);
    end
  end

  // Tracked token
  // One pushed word, picked freely, is followed to the head: the number of
  // words ahead of it only falls by pops, and it must leave with its data.
  logic                 token_valid_q;
  logic [    WIDTH-1:0] token_data_q;
  logic [FillWidth-1:0] token_ahead_q;
  logic                 token_pop;

  assign token_pop = token_valid_q && pop && (token_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_ahead_q <= '0;
    end else if (flush || token_pop) begin
      token_valid_q <= 1'b0;
    end else if (!token_valid_q && push && token_pick) begin
      token_valid_q <= 1'b1;
      token_ahead_q <= fill - FillWidth'(pop);
    end else if (token_valid_q && pop) begin
      token_ahead_q <= token_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!token_valid_q && push && token_pick) begin
      token_data_q <= in_data;
    end
  end

  // Fill within bounds and following the transfers
  a_fill_model :
  assert property (@(posedge clk) !rst_n || fill == model_fill_q);

  a_fill_range :
  assert property (@(posedge clk) !rst_n || fill <= FullFill);

  a_ready_flag :
  assert property (@(posedge clk) !rst_n || in_ready == (fill != FullFill));

  a_valid_flag :
  assert property (@(posedge clk) !rst_n || out_valid == (fill != '0));

  // Nothing lost, duplicated or reordered
  a_token_inside :
  assert property (@(posedge clk) !rst_n || !token_valid_q || token_ahead_q < fill);

  a_token_data :
  assert property (@(posedge clk) !rst_n || !token_pop || out_data == token_data_q);

endmodule
