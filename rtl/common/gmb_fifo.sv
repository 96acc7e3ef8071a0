// Valid/ready FIFO with flop storage
//
// A ring of DEPTH flop entries with write and read pointers and a fill count.
// The head is read straight from the storage flops, so out_data has no
// combinational path from in_data. Flush empties the FIFO in one cycle.

module gmb_fifo #(
    parameter  int unsigned WIDTH     = 8,
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned FillWidth = $clog2(DEPTH + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  logic [    WIDTH-1:0] in_data,
    output logic                 out_valid,
    input  logic                 out_ready,
    output logic [    WIDTH-1:0] out_data,
    output logic [FillWidth-1:0] fill
);

  localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);
  localparam logic [FillWidth-1:0] FullFill = FillWidth'(DEPTH);

  logic [       WIDTH-1:0] fifo_entry_q     [DEPTH];
  logic [PointerWidth-1:0] fifo_write_ptr_q;
  logic [PointerWidth-1:0] fifo_read_ptr_q;
  logic [   FillWidth-1:0] fifo_fill_q;
  logic                    fifo_push;
  logic                    fifo_pop;

  function automatic logic [PointerWidth-1:0] next_pointer(input logic [PointerWidth-1:0] pointer);
    return (pointer == LastEntry) ? '0 : pointer + 1'b1;
  endfunction

  assign in_ready  = (fifo_fill_q != FullFill);
  assign out_valid = (fifo_fill_q != '0);
  assign fifo_push = in_valid && in_ready;
  assign fifo_pop  = out_valid && out_ready;

  // Storage
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_entry_q[fifo_write_ptr_q] <= in_data;
    end
  end

  // Pointers and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr_q <= '0;
    end else if (flush) begin
      fifo_write_ptr_q <= '0;
    end else if (fifo_push) begin
      fifo_write_ptr_q <= next_pointer(fifo_write_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_read_ptr_q <= '0;
    end else if (flush) begin
      fifo_read_ptr_q <= '0;
    end else if (fifo_pop) begin
      fifo_read_ptr_q <= next_pointer(fifo_read_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_fill_q <= '0;
    end else if (flush) begin
      fifo_fill_q <= '0;
    end else if (fifo_push && !fifo_pop) begin
      fifo_fill_q <= fifo_fill_q + 1'b1;
    end else if (fifo_pop && !fifo_push) begin
      fifo_fill_q <= fifo_fill_q - 1'b1;
    end
  end

  // Head select
  // An AND-OR over the real entries, because at a depth that is not a power of
  // two the pointer can also take values that have no entry.
  always_comb begin
    out_data = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (fifo_read_ptr_q == PointerWidth'(entry)) begin
        out_data |= fifo_entry_q[entry];
      end
    end
  end

  assign fill = fifo_fill_q;

endmodule
