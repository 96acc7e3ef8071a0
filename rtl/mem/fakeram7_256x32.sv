// Simulation model of the PDK's fakeram7_256x32 macro

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned Depth = 256;

  logic [31:0] mem_array_q[Depth];

  // An access with unknown controls leaves the read data unknown and, where it
  // may have been a write, every word that it may have written.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if ($isunknown({ce_in, we_in, addr_in})) begin
        rd_out <= 'x;
        if (we_in !== 1'b0) begin
          if ($isunknown(addr_in)) begin
            for (int unsigned word = 0; word < Depth; word++) begin
              mem_array_q[word] <= 'x;
            end
          end else begin
            mem_array_q[addr_in] <= 'x;
          end
        end
      end else if (we_in) begin
        mem_array_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_array_q[addr_in];
      end
    end
  end

endmodule
