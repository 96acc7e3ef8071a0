// Vectoring buffer line banks, write queue and matrix reads
//
// Every line has one RAM of VecAreaTones tones, so the matrix reads tone k of
// every member in one cycle. Tones taken at the input wait in a 16-entry write
// queue and go to their bank in a cycle that the bank has no read. A matrix
// read is registered with its per-line addresses, reaches the banks one cycle
// later, and its data leaves exactly VecBufferReadLatency cycles after the
// request, masked to the lines that the read names.

module gmb_vec_buffer_banks
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned PART_WIDTH = VecUsPartWidth,
    parameter  int unsigned SLOTS      = 16,
    localparam int unsigned SlotWidth  = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic drop,

    // Tones from the input, with their area address
    input  logic                        in_buf_wr_valid,
    output logic                        buf_in_wr_ready,
    input  logic [    VecLineWidth-1:0] in_buf_wr_line,
    input  logic [VecAreaAddrWidth-1:0] in_buf_wr_addr,
    input  logic [    2*PART_WIDTH-1:0] in_buf_wr_data,
    input  logic                        in_buf_wr_store,
    input  logic                        in_buf_wr_done,
    input  logic [       SlotWidth-1:0] in_buf_wr_slot,

    // A symbol whose last tone is in its bank
    output logic                 buf_in_stored_valid,
    output logic [SlotWidth-1:0] buf_in_stored_slot,

    // Reads of the current symbol
    input  logic                                                   mat_buf_rd_valid,
    input  logic          [VecToneWidth-1:0]                       mat_buf_rd_tone,
    input  gmb_vec_mask_t                                          cur_buf_rd_lanes,
    input  logic          [    VecLines-1:0][VecAreaAddrWidth-1:0] cur_buf_rd_base,
    output logic          [    VecLines-1:0][    2*PART_WIDTH-1:0] buf_mat_rd_data
);

  localparam int unsigned WriteDepth = 16;
  localparam int unsigned WordWidth = 2 * PART_WIDTH;

  typedef struct packed {
    logic [VecLineWidth-1:0]     line;
    logic [VecAreaAddrWidth-1:0] addr;
    logic [WordWidth-1:0]        data;
    logic                        store;
    logic                        done;
    logic [SlotWidth-1:0]        slot;
  } write_entry_t;

  localparam int unsigned WriteEntryWidth = $bits(write_entry_t);

  write_entry_t                                                   write_in;
  write_entry_t                                                   write_head;
  logic                                                           write_head_valid;
  logic                                                           write_pop;
  logic          [     WriteEntryWidth-1:0]                       write_head_bits;
  logic          [$clog2(WriteDepth+1)-1:0]                       write_fill;
  logic                                                           write_fill_unused;

  logic                                                           read_valid_s1;
  gmb_vec_mask_t                                                  read_lanes_s1;
  logic          [            VecLines-1:0][VecAreaAddrWidth-1:0] read_addr_s1;
  gmb_vec_mask_t                                                  read_lanes_s2;

  logic          [            VecLines-1:0]                       bank_read;
  logic          [            VecLines-1:0]                       bank_write;
  logic          [            VecLines-1:0]                       bank_en;
  logic          [            VecLines-1:0][VecAreaAddrWidth-1:0] bank_addr;
  logic          [            VecLines-1:0][       WordWidth-1:0] bank_rdata;

  // Write queue
  assign write_in = '{
          line: in_buf_wr_line,
          addr: in_buf_wr_addr,
          data: in_buf_wr_data,
          store: in_buf_wr_store,
          done: in_buf_wr_done,
          slot: in_buf_wr_slot
      };

  gmb_fifo #(
      .WIDTH(WriteEntryWidth),
      .DEPTH(WriteDepth)
  ) u_write_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (in_buf_wr_valid),
      .in_ready (buf_in_wr_ready),
      .in_data  (write_in),
      .out_valid(write_head_valid),
      .out_ready(write_pop),
      .out_data (write_head_bits),
      .fill     (write_fill)
  );

  assign write_head = write_head_bits;
  assign write_fill_unused = ^write_fill;

  // The head waits only while a read holds its bank
  assign write_pop = write_head_valid && !drop
      && (!write_head.store || !(read_valid_s1 && read_lanes_s1[write_head.line]));

  assign buf_in_stored_valid = write_pop && write_head.done;
  assign buf_in_stored_slot = write_head.slot;

  // Read request stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_lanes_s1 <= '0;
      read_lanes_s2 <= '0;
    end else begin
      read_valid_s1 <= mat_buf_rd_valid;
      read_lanes_s1 <= mat_buf_rd_valid ? cur_buf_rd_lanes : '0;
      read_lanes_s2 <= read_lanes_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (mat_buf_rd_valid) begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        read_addr_s1[line] <= cur_buf_rd_base[line] + VecAreaAddrWidth'(mat_buf_rd_tone);
      end
    end
  end

  // Banks, reads first
  for (genvar line = 0; line < VecLines; line++) begin : g_bank
    assign bank_read[line] = read_lanes_s1[line];
    assign bank_write[line] = write_pop && write_head.store
        && (write_head.line == VecLineWidth'(line));
    assign bank_en[line] = bank_read[line] || bank_write[line];
    assign bank_addr[line] = bank_read[line] ? read_addr_s1[line] : write_head.addr;

    gmb_ram_sp #(
        .DEPTH(VecAreaTones),
        .WIDTH(WordWidth)
    ) u_bank (
        .clk      (clk),
        .ram_en   (bank_en[line]),
        .ram_we   (!bank_read[line]),
        .ram_addr (bank_addr[line]),
        .ram_wdata(write_head.data),
        .ram_rdata(bank_rdata[line])
    );

    assign buf_mat_rd_data[line] = read_lanes_s2[line] ? bank_rdata[line] : '0;
  end

endmodule
