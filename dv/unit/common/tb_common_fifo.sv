// Random traffic through one gmb_fifo against a queue model

module tb_common_fifo #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  localparam int unsigned FillWidth = $clog2(DEPTH + 1);

  logic                        flush;
  logic                        in_valid;
  logic                        in_ready;
  logic        [    WIDTH-1:0] in_data;
  logic                        out_valid;
  logic                        out_ready;
  logic        [    WIDTH-1:0] out_data;
  logic        [FillWidth-1:0] fill;

  logic        [    WIDTH-1:0] model_queue  [$];
  int unsigned                 cycle;
  int unsigned                 phase_left;
  int unsigned                 push_percent;
  int unsigned                 pop_percent;

  gmb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  task automatic check(input bit condition, input string what);
    check_count <= check_count + 1;
    if (!condition) begin
      error_count <= error_count + 1;
      $error("fifo %0dx%0d: %s (fill %0d, model %0d)", DEPTH, WIDTH, what, fill,
             model_queue.size());
    end
  endtask

  initial begin
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    phase_left = 0;
    done = 1'b0;
    error_count = 0;
    check_count = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    if (!done) begin
      if (!rst_n) begin
        model_queue.delete();
      end else begin
        // Outputs against the model
        check(fill == FillWidth'(model_queue.size()), "fill");
        check(out_valid == (model_queue.size() != 0), "out_valid");
        check(in_ready == (model_queue.size() != DEPTH), "in_ready");
        if (model_queue.size() != 0) begin
          check(out_data === model_queue[0], "out_data");
        end

        // Transfers of this cycle
        if (flush) begin
          model_queue.delete();
        end else begin
          if (out_valid && out_ready) begin
            void'(model_queue.pop_front());
          end
          if (in_valid && in_ready) begin
            model_queue.push_back(in_data);
          end
        end
      end

      // Phases from steady flow to full and empty stretches
      if (phase_left == 0) begin
        push_percent <= $urandom_range(10, 90);
        pop_percent  <= $urandom_range(10, 90);
        phase_left   <= $urandom_range(100, 1000);
      end else begin
        phase_left <= phase_left - 1;
      end

      cycle <= cycle + 1;
      if (cycle == CYCLES) begin
        done      <= 1'b1;
        in_valid  <= 1'b0;
        out_ready <= 1'b0;
        flush     <= 1'b0;
      end else begin
        in_valid  <= ($urandom_range(99) < push_percent);
        in_data   <= WIDTH'($urandom());
        out_ready <= ($urandom_range(99) < pop_percent);
        flush     <= ($urandom_range(299) == 0);
      end
    end
  end

endmodule
