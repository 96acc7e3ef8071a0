// Proof harness for the write queue of the buffer banks

module gmb_vec_buffer_banks_formal
  import gmb_vec_pkg::*;
#(
    localparam int unsigned Slots     = 16,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,
    input logic drop,

    input logic                        in_buf_wr_valid,
    input logic [    VecLineWidth-1:0] in_buf_wr_line,
    input logic [VecAreaAddrWidth-1:0] in_buf_wr_addr,
    input logic                        in_buf_wr_store,
    input logic                        in_buf_wr_done,
    input logic [       SlotWidth-1:0] in_buf_wr_slot,

    input logic                                                   mat_buf_rd_valid,
    input logic          [VecToneWidth-1:0]                       mat_buf_rd_tone,
    input gmb_vec_mask_t                                          cur_buf_rd_lanes,
    input logic          [    VecLines-1:0][VecAreaAddrWidth-1:0] cur_buf_rd_base
);

  logic                                       buf_in_wr_ready;
  logic                                       buf_in_stored_valid;
  logic [SlotWidth-1:0]                       buf_in_stored_slot;
  logic [ VecLines-1:0][2*VecUsPartWidth-1:0] buf_mat_rd_data;

  gmb_vec_buffer_banks #(
      .PART_WIDTH(VecUsPartWidth),
      .SLOTS     (Slots)
  ) u_banks (
      .clk                (clk),
      .rst_n              (rst_n),
      .drop               (drop),
      .in_buf_wr_valid    (in_buf_wr_valid),
      .buf_in_wr_ready    (buf_in_wr_ready),
      .in_buf_wr_line     (in_buf_wr_line),
      .in_buf_wr_addr     (in_buf_wr_addr),
      .in_buf_wr_data     ('0),
      .in_buf_wr_store    (in_buf_wr_store),
      .in_buf_wr_done     (in_buf_wr_done),
      .in_buf_wr_slot     (in_buf_wr_slot),
      .buf_in_stored_valid(buf_in_stored_valid),
      .buf_in_stored_slot (buf_in_stored_slot),
      .mat_buf_rd_valid   (mat_buf_rd_valid),
      .mat_buf_rd_tone    (mat_buf_rd_tone),
      .cur_buf_rd_lanes   (cur_buf_rd_lanes),
      .cur_buf_rd_base    (cur_buf_rd_base),
      .buf_mat_rd_data    (buf_mat_rd_data)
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

  // The matrix reads at most every other cycle
  logic read_q;
  logic head_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      head_waited_q <= 1'b0;
    end else begin
      read_q        <= mat_buf_rd_valid;
      head_waited_q <= u_banks.write_head_valid && !u_banks.write_pop && !drop;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!in_buf_wr_valid && !mat_buf_rd_valid && !drop);
    end
    if (mat_buf_rd_valid) begin
      assume (!read_q);
    end
  end

  // Property: a queued write waits at most one cycle at the head
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      if (head_waited_q && u_banks.write_head_valid && !drop) begin
        assert (u_banks.write_pop);
      end
    end
  end

endmodule
