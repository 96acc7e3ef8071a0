// Solver word issue
//
// Turns one pass of the sequencer into a stream of words for the lanes. Dot
// passes run up to four independent dots in the four slots, one word per
// cycle in slot order, so that each slot comes round again exactly when its
// lane sums leave the adders. Stream passes have no running sum and issue a
// word every cycle. After the last word we wait for the pass to drain, so the
// next pass always reads what this one wrote.

module gmb_slv_issue
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           seq_issue_start,
    input slv_pass_t                      seq_issue_pass,
    input logic      [  SlvTapsWidth-1:0] job_taps,
    input logic      [SlvWindowWidth-1:0] job_window,
    input logic                           seq_issue_kill,
    input logic                           data_issue_stall,

    output logic       issue_seq_done,
    output slv_issue_t issue_data_word_s0
);

  localparam int unsigned CountWidth = SlvIndexWidth + 1;
  localparam int unsigned DrainWidth = 6;

  // Cycles from the last word to the point where its results can be read
  localparam logic [DrainWidth-1:0] DrainDot = 6'd32;
  localparam logic [DrainWidth-1:0] DrainUpdate = 6'd12;
  localparam logic [DrainWidth-1:0] DrainProduct = 6'd8;
  localparam logic [DrainWidth-1:0] DrainLoad = 6'd2;

  typedef logic [CountWidth-1:0] count_t;

  logic                          active_q;
  logic                          draining_q;
  logic       [  DrainWidth-1:0] drain_q;
  slv_pass_t                     pass_q;
  slv_index_t                    group_q;
  slv_index_t                    word_q;
  logic       [             1:0] slot_q;
  count_t                        dot_end_q;

  count_t                        taps_count;
  count_t                        window_count;
  slv_index_t                    dot;
  slv_index_t                    dot_first;
  count_t                        dot_end;
  count_t                        words;
  logic                          ring;
  logic                          emit;
  logic                          last_word;
  logic                          last_group;
  logic                          advance;
  logic                          finish;
  count_t                        element;
  logic       [SlvElemWidth-1:0] row_elem;
  logic       [SlvElemWidth-1:0] dot_elem;
  slv_addr_t                     matrix_base;
  slv_addr_t                     row_words;
  slv_addr_t                     dot_words;
  slv_issue_t                    word_next;
  logic       [  DrainWidth-1:0] drain_start;

  function automatic count_t quarter_up(input count_t count);
    return (count + count_t'(SlvLanes - 1)) >> $clog2(SlvLanes);
  endfunction

  function automatic count_t quarter_plus_one(input slv_index_t index);
    return (count_t'(index) >> $clog2(SlvLanes)) + count_t'(1);
  endfunction

  function automatic slv_addr_t z_column(input logic [SlvElemWidth-1:0] column);
    return SlvZBase + (slv_addr_t'(column) << $clog2(SlvZStride));
  endfunction

  // Lane l is live while first + l is below the limit
  function automatic logic [SlvLanes-1:0] lane_mask(input count_t first, input count_t limit);
    logic [SlvLanes-1:0] mask;
    for (int lane = 0; lane < SlvLanes; lane++) begin
      mask[lane] = (first + count_t'(lane)) < limit;
    end
    return mask;
  endfunction

  assign taps_count   = count_t'(job_taps);
  assign window_count = count_t'(job_window);

  // Dots of the pass
  always_comb begin
    dot_first = '0;
    dot_end   = count_t'(1);
    case (seq_issue_pass.kind)
      PASS_CHOL_DIAG: begin
        dot_first = seq_issue_pass.row;
        dot_end   = count_t'(seq_issue_pass.row) + count_t'(1);
      end
      PASS_CHOL_OFF: begin
        dot_first = seq_issue_pass.row + slv_index_t'(1);
        dot_end   = count_t'(seq_issue_pass.size);
      end
      PASS_Z, PASS_AUTO: dot_end = window_count;
      PASS_RDELTA: dot_end = count_t'(seq_issue_pass.row) + count_t'(1);
      PASS_U: dot_end = quarter_up(taps_count);
      default: dot_end = count_t'(1);
    endcase
  end

  // Words per dot of the current group
  always_comb begin
    case (pass_q.kind)
      PASS_LOAD_G, PASS_CHOL_DIAG, PASS_CHOL_OFF, PASS_FWD, PASS_Z:
      words = quarter_plus_one(pass_q.row);
      PASS_LOAD_Z, PASS_RDELTA: words = quarter_up(taps_count);
      PASS_NORM: words = quarter_up(count_t'(pass_q.size));
      PASS_BACK: words = quarter_up(count_t'(pass_q.row));
      PASS_U: words = window_count;
      PASS_AUTO: words = quarter_up(window_count - count_t'(group_q));
      default: words = quarter_up(window_count);
    endcase
  end

  assign ring = pass_is_ring(pass_q.kind);
  assign dot = group_q + slv_index_t'(slot_q);
  assign emit = !ring || (count_t'(dot) < dot_end_q);
  assign last_word = (count_t'(word_q) == words - count_t'(1));
  assign last_group = (count_t'(group_q) + count_t'(SlvSlots)) >= dot_end_q;
  assign advance = active_q && !data_issue_stall;
  assign finish = advance && last_word && (!ring || ((slot_q == 2'd3) && last_group));

  always_comb begin
    if (pass_is_dot(pass_q.kind)) begin
      drain_start = DrainDot;
    end else if (pass_is_update(pass_q.kind) || (pass_q.kind == PASS_U)) begin
      drain_start = DrainUpdate;
    end else if (pass_is_product(pass_q.kind)) begin
      drain_start = DrainProduct;
    end else begin
      drain_start = DrainLoad;
    end
  end

  // Pass state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      draining_q <= 1'b0;
      drain_q    <= '0;
      pass_q     <= '0;
      group_q    <= '0;
      word_q     <= '0;
      slot_q     <= '0;
      dot_end_q  <= '0;
    end else if (seq_issue_kill) begin
      active_q   <= 1'b0;
      draining_q <= 1'b0;
    end else if (seq_issue_start) begin
      active_q  <= 1'b1;
      pass_q    <= seq_issue_pass;
      group_q   <= dot_first;
      word_q    <= '0;
      slot_q    <= '0;
      dot_end_q <= dot_end;
    end else if (advance) begin
      if (finish) begin
        active_q   <= 1'b0;
        draining_q <= 1'b1;
        drain_q    <= drain_start;
      end else if (!ring) begin
        word_q <= word_q + slv_index_t'(1);
      end else if (slot_q != 2'd3) begin
        slot_q <= slot_q + 2'd1;
      end else begin
        slot_q <= '0;
        if (last_word) begin
          word_q  <= '0;
          group_q <= group_q + slv_index_t'(SlvSlots);
        end else begin
          word_q <= word_q + slv_index_t'(1);
        end
      end
    end else if (draining_q) begin
      if (drain_q == '0) begin
        draining_q <= 1'b0;
      end else begin
        drain_q <= drain_q - DrainWidth'(1);
      end
    end
  end

  assign issue_seq_done = draining_q && (drain_q == '0);

  logic unused_pass_fields;
  assign unused_pass_fields = ^{pass_q.use_best, pass_q.broadcast, seq_issue_pass.matrix_g};

  // Word fields
  assign element = count_t'({word_q, 2'b00});
  assign row_elem = pass_q.row[SlvElemWidth-1:0];
  assign dot_elem = dot[SlvElemWidth-1:0];
  assign matrix_base = pass_q.matrix_g ? SlvGBase : SlvRBase;
  assign row_words = row_start(row_elem);
  assign dot_words = row_start(dot_elem);

  always_comb begin
    word_next       = '0;
    word_next.valid = advance && emit;
    word_next.slot  = slot_q;
    word_next.first = (word_q == '0);
    word_next.last  = last_word;
    word_next.word  = word_q[SlvElemWidth-1:0];
    word_next.mask  = lane_mask(element, window_count);

    case (pass_q.kind)
      PASS_LOAD_G: begin
        word_next.ram_addr = SlvGBase + row_words + slv_addr_t'(word_q);
      end
      PASS_LOAD_Z: begin
        word_next.ram_addr = z_column(row_elem) + slv_addr_t'(word_q);
      end
      PASS_CHOL_DIAG, PASS_CHOL_OFF: begin
        word_next.ram_addr    = matrix_base + dot_words + slv_addr_t'(word_q);
        word_next.mask        = lane_mask(element, count_t'(pass_q.row));
        word_next.base_lane   = pass_q.row[1:0];
        word_next.base_index  = dot - pass_q.row;
        word_next.scale_index = row_elem;
        word_next.dest_addr   = matrix_base + dot_words + slv_addr_t'(row_elem[SlvElemWidth-1:2]);
        word_next.dest_bank   = pass_q.row[1:0];
      end
      PASS_Z: begin
        word_next.ram_addr = z_column(dot_elem) + slv_addr_t'(word_q);
        word_next.mask = lane_mask(element, count_t'(pass_q.row));
        word_next.base_index = slv_index_t'(pass_q.delay) + dot - pass_q.row
            + slv_index_t'(job_taps) - slv_index_t'(1);
        word_next.scale_index = row_elem;
        word_next.dest_addr = z_column(dot_elem) + slv_addr_t'(row_elem[SlvElemWidth-1:2]);
        word_next.dest_bank = pass_q.row[1:0];
      end
      PASS_RDELTA: begin
        word_next.ram_addr   = z_column(dot_elem) + slv_addr_t'(word_q);
        word_next.mask       = lane_mask(element, taps_count);
        word_next.base_index = pass_q.row - dot;
        word_next.dest_addr  = SlvRBase + row_words + slv_addr_t'(dot_elem[SlvElemWidth-1:2]);
        word_next.dest_bank  = dot[1:0];
        word_next.dest_diag  = (dot == pass_q.row);
        word_next.dest_elem  = row_elem;
      end
      PASS_FWD: begin
        word_next.ram_addr    = SlvRBase + row_words + slv_addr_t'(word_q);
        word_next.mask        = lane_mask(element, count_t'(pass_q.row));
        word_next.base_index  = pass_q.row;
        word_next.scale_index = row_elem;
        word_next.dest_elem   = row_elem;
      end
      PASS_BACK: begin
        word_next.ram_addr = matrix_base + row_words + slv_addr_t'(word_q);
        word_next.mask     = lane_mask(element, count_t'(pass_q.row));
      end
      PASS_NORM: begin
        word_next.mask = lane_mask(element, count_t'(pass_q.size));
      end
      PASS_AUTO: begin
        word_next.mask      = lane_mask(element, window_count - count_t'(dot));
        word_next.offset    = dot + slv_index_t'(element);
        word_next.scale_two = (dot != '0);
        word_next.dest_elem = dot_elem;
      end
      PASS_U: begin
        word_next.ram_addr  = z_column(word_q[SlvElemWidth-1:0]) + slv_addr_t'(dot);
        word_next.mask      = lane_mask(count_t'({dot, 2'b00}), taps_count);
        word_next.dest_elem = dot_elem;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_data_word_s0 <= '0;
    end else begin
      issue_data_word_s0 <= word_next;
    end
  end

endmodule
