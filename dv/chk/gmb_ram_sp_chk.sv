// Checker for gmb_ram_sp

module gmb_ram_sp_chk #(
    parameter  int unsigned DEPTH     = 1024,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 ram_en,
    input logic                 ram_we,
    input logic [AddrWidth-1:0] ram_addr,
    input logic [    WIDTH-1:0] ram_wdata,
    input logic [    WIDTH-1:0] ram_rdata
);

  // Words written with known data
  // The wrapper has no reset, so these flags start unknown, which an
  // antecedent takes as false, and the checker only judges accesses whose
  // enable is known.
  logic word_known_q [DEPTH];
  logic read_known_q;

  always_ff @(posedge clk) begin
    if (ram_en === 1'b1 && ram_we === 1'b1 && !$isunknown(ram_addr) && 32'(ram_addr) < DEPTH) begin
      word_known_q[ram_addr] <= !$isunknown(ram_wdata);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en === 1'b1 && ram_we === 1'b0) begin
      read_known_q <= !$isunknown(ram_addr) && 32'(ram_addr) < DEPTH && word_known_q[ram_addr];
    end
  end

  default clocking @(posedge clk);
  endclocking

  // Access well formed
  a_access_known :
  assert property (ram_en === 1'b1 |-> !$isunknown({ram_we, ram_addr}));

  a_address_range :
  assert property (ram_en === 1'b1 |-> 32'(ram_addr) < DEPTH);

  // Written data comes back known
  a_read_known :
  assert property (read_known_q |-> !$isunknown(ram_rdata));

  // Read data held between reads
  a_read_held :
  assert property (ram_en === 1'b0 || ram_we === 1'b1 |=> $stable(ram_rdata));

endmodule

bind gmb_ram_sp gmb_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_gmb_ram_sp_chk (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
);
