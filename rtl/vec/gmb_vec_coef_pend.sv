// Pending row list of a read-modify-write store
//
// Each accepted change holds a slot from its acceptance until its write (or,
// for a read, its answer). Slots are used in acceptance order and pass three
// pointers in turn: the read pointer issues the row read, the ready pointer
// marks the modified row as ready, and the head retires it. Any slot row that
// matches a query row is reported as a hit, so the owner refuses that request.
// The head's valid flag is worked out a cycle ahead and comes from a flop,
// and the head slot of the next cycle is given for copies of its contents.

module gmb_vec_coef_pend
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned QUERIES   = 3,
    localparam int unsigned SlotWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Row queries of the waiting requests
    input  logic [QUERIES-1:0][VecRowAddrWidth-1:0] query_row,
    output logic [QUERIES-1:0]                      query_hit,
    output logic                                    pend_full,

    // Acceptance
    input  logic                       accept_valid,
    input  logic [VecRowAddrWidth-1:0] accept_row,
    output logic [      SlotWidth-1:0] accept_slot,

    // Row read
    output logic                       read_valid,
    output logic [      SlotWidth-1:0] read_slot,
    output logic [VecRowAddrWidth-1:0] read_row,
    input  logic                       read_issue,

    // Modified row ready, in read order
    input  logic                 ready_mark,
    output logic [SlotWidth-1:0] ready_slot,

    // Retirement
    output logic                       head_valid,
    output logic                       head_valid_next,
    output logic [      SlotWidth-1:0] head_slot_next,
    output logic [VecRowAddrWidth-1:0] head_row,
    input  logic                       retire,

    output logic [DEPTH-1:0] slot_valid
);

  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(DEPTH - 1);

  logic [    DEPTH-1:0]                      valid_q;
  logic [    DEPTH-1:0]                      read_done_q;
  logic [    DEPTH-1:0]                      ready_q;
  logic [    DEPTH-1:0][VecRowAddrWidth-1:0] row_q;
  logic [SlotWidth-1:0]                      tail_q;
  logic [SlotWidth-1:0]                      read_ptr_q;
  logic [SlotWidth-1:0]                      ready_ptr_q;
  logic [SlotWidth-1:0]                      head_q;
  logic                                      head_valid_q;
  logic                                      stay_valid;
  logic                                      move_valid;

  function automatic logic [SlotWidth-1:0] next_slot(input logic [SlotWidth-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  // Queries
  always_comb begin
    for (int unsigned query = 0; query < QUERIES; query++) begin
      query_hit[query] = 1'b0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (valid_q[slot] && row_q[slot] == query_row[query]) begin
          query_hit[query] = 1'b1;
        end
      end
    end
  end

  // Pointer reads
  // The slots are picked by compare rather than by index, because a depth
  // that is not a power of two leaves pointer codes with no slot.
  always_comb begin
    pend_full  = 1'b0;
    read_valid = 1'b0;
    read_row   = '0;
    head_row   = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (tail_q == SlotWidth'(slot)) begin
        pend_full = valid_q[slot];
      end
      if (read_ptr_q == SlotWidth'(slot)) begin
        read_valid = valid_q[slot] && !read_done_q[slot];
        read_row   = row_q[slot];
      end
      if (head_q == SlotWidth'(slot)) begin
        head_row = row_q[slot];
      end
    end
  end

  // Head valid in the next cycle, for the head kept and for the next slot
  always_comb begin
    stay_valid = head_valid_q || (ready_mark && ready_ptr_q == head_q);
    move_valid = 1'b0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (next_slot(head_q) == SlotWidth'(slot) && DEPTH > 1) begin
        move_valid = (valid_q[slot] && ready_q[slot])
            || (ready_mark && ready_ptr_q == SlotWidth'(slot));
      end
    end
  end

  assign head_valid      = head_valid_q;
  assign head_valid_next = retire ? move_valid : stay_valid;
  assign head_slot_next  = retire ? next_slot(head_q) : head_q;

  assign accept_slot     = tail_q;
  assign read_slot       = read_ptr_q;
  assign ready_slot      = ready_ptr_q;
  assign slot_valid      = valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q      <= '0;
      read_ptr_q  <= '0;
      ready_ptr_q <= '0;
      head_q      <= '0;
    end else begin
      if (accept_valid) begin
        tail_q <= next_slot(tail_q);
      end
      if (read_issue) begin
        read_ptr_q <= next_slot(read_ptr_q);
      end
      if (ready_mark) begin
        ready_ptr_q <= next_slot(ready_ptr_q);
      end
      if (retire) begin
        head_q <= next_slot(head_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      read_done_q <= '0;
      ready_q     <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (accept_valid && tail_q == SlotWidth'(slot)) begin
          valid_q[slot]     <= 1'b1;
          read_done_q[slot] <= 1'b0;
          ready_q[slot]     <= 1'b0;
        end else begin
          if (retire && head_q == SlotWidth'(slot)) begin
            valid_q[slot] <= 1'b0;
          end
          if (read_issue && read_ptr_q == SlotWidth'(slot)) begin
            read_done_q[slot] <= 1'b1;
          end
          if (ready_mark && ready_ptr_q == SlotWidth'(slot)) begin
            ready_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (accept_valid && tail_q == SlotWidth'(slot)) begin
        row_q[slot] <= accept_row;
      end
    end
  end

endmodule
