// Descriptor FIFO with a tag matcher on every entry
//
// Entries shift toward slot 0 on a pop, so a slot number is the entry's age
// and the oldest match is a priority encode of the per-slot compares.

module gmb_feq_desc
  import gmb_pkg::*;
#(
    parameter  int unsigned DESC_DEPTH = 8,
    localparam int unsigned AgeWidth   = $clog2(DESC_DEPTH),
    localparam int unsigned FillWidth  = $clog2(DESC_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic      buf_feq_desc_valid,
    input  gmb_desc_t buf_feq_desc,
    output logic      feq_buf_desc_ready,

    input  logic         [LineWidth-1:0] match_line,
    input  gmb_sym_tag_t                 match_tag,
    output logic                         match_found,
    output logic         [ AgeWidth-1:0] match_age,

    input  logic                      desc_pop,
    output gmb_desc_t                 desc_head,
    output logic      [FillWidth-1:0] desc_fill
);

  localparam logic [FillWidth-1:0] FullFill = FillWidth'(DESC_DEPTH);

  gmb_desc_t                  entry_q    [DESC_DEPTH];
  logic      [ FillWidth-1:0] fill_q;
  logic      [ FillWidth-1:0] write_slot;
  logic                       push;
  logic      [DESC_DEPTH-1:0] slot_hit;

  assign feq_buf_desc_ready = (fill_q != FullFill);
  assign push               = buf_feq_desc_valid && feq_buf_desc_ready;
  assign write_slot         = fill_q - FillWidth'(desc_pop);

  // Storage
  for (genvar slot = 0; slot < DESC_DEPTH; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (push && write_slot == FillWidth'(slot)) begin
        entry_q[slot] <= buf_feq_desc;
      end else if (desc_pop && slot < DESC_DEPTH - 1) begin
        entry_q[slot] <= entry_q[(slot+1)%DESC_DEPTH];
      end
    end

    assign slot_hit[slot] = (FillWidth'(slot) < fill_q) && (entry_q[slot].line == match_line)
        && (entry_q[slot].tag == match_tag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (push != desc_pop) begin
      fill_q <= push ? fill_q + 1'b1 : fill_q - 1'b1;
    end
  end

  // Oldest match
  always_comb begin
    match_found = 1'b0;
    match_age   = '0;
    for (int slot = DESC_DEPTH - 1; slot >= 0; slot--) begin
      if (slot_hit[slot]) begin
        match_found = 1'b1;
        match_age   = AgeWidth'(slot);
      end
    end
  end

  assign desc_head = entry_q[0];
  assign desc_fill = fill_q;

endmodule
