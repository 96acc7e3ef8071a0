// Vectoring buffer set table
//
// Each entry is an open or closed set with the configuration it captured, its
// members' lines and area bases, and the members still waiting for the
// matrix. At most four sets are open. A set closes when it is complete, when
// it times out, or on a stall while it holds the head. Closed sets keep their
// entry until their members' storage is freed, or until the cycle after their
// closure when they never got a member.

module gmb_vec_buffer_sets
  import gmb_vec_pkg::*;
#(
    parameter  int unsigned SETS    = 8,
    localparam int unsigned SetWidth = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic drop,

    input gmb_vec_cfg_t                       ctl_buf_cfg,
    input logic         [VecTimeoutWidth-1:0] ctl_buf_timeout,

    // Lookup of a first tone
    input  logic [ VecSeqWidth-1:0]                  in_set_index,
    input  logic [ VecSeqWidth-1:0]                  in_set_user,
    input  logic [VecLineWidth-1:0]                  in_set_line,
    input  logic [    VecLines-1:0][VecSeqWidth-1:0] ctl_buf_offset,
    output logic                                     set_in_hit,
    output logic [    SetWidth-1:0]                  set_in_hit_id,
    output logic                                     set_in_hit_vectored,
    output logic                                     set_in_hit_taken,
    output logic                                     set_in_newer,
    output logic                                     set_in_full,
    output logic [    SetWidth-1:0]                  set_in_free_id,

    // Open a set at the looked-up index
    input logic in_set_open,

    // A member decided at its last tone
    input logic                        in_set_join,
    input logic [        SetWidth-1:0] in_set_join_id,
    input logic [    VecLineWidth-1:0] in_set_join_line,
    input logic [VecAreaAddrWidth-1:0] in_set_join_base,

    // The arriving symbol still names this set
    input logic                in_set_hold,
    input logic [SetWidth-1:0] in_set_hold_id,

    // Stall while the set holds the head, or for a full table while no set
    // holds it
    input logic                in_set_stall_close,
    input logic [SetWidth-1:0] in_set_stall_id,
    input logic                in_set_stale_close,

    // A member handed to the matrix, and the set's storage freed
    input logic                out_set_handoff,
    input logic [SetWidth-1:0] out_set_handoff_id,
    input logic                out_set_release,
    input logic [SetWidth-1:0] out_set_release_id,

    // State of every entry, with this cycle's opening folded in
    output logic          [SETS-1:0]                                               set_valid,
    output logic          [SETS-1:0]                                               set_open,
    output logic          [SETS-1:0][       VecSeqWidth-1:0]                       set_index,
    output logic          [SETS-1:0][          VecLines-1:0][VecAreaAddrWidth-1:0] set_base,
    output logic          [SETS-1:0][$clog2(VecLines+1)-1:0]                       set_pending,
    output logic          [SETS-1:0]                                               set_first_done,
    output logic          [SETS-1:0]                                               set_open_q,
    output gmb_vec_cfg_t  [SETS-1:0]                                               set_cfg_q,
    output gmb_vec_mask_t [SETS-1:0]                                               set_present_q,

    output gmb_vec_mask_t set_ctl_missing
);

  localparam int unsigned PendingWidth = $clog2(VecLines + 1);
  localparam int unsigned MissingWidth = 4;
  localparam int unsigned OpenMax = 4;
  localparam int unsigned Cases = 4;
  localparam int unsigned CaseNone = 0;
  localparam int unsigned CaseJoin = 1;
  localparam int unsigned CaseStall = 2;
  localparam int unsigned CaseStale = 3;

  localparam int unsigned CompareWidth = 32;

  // Magnitude compare as a tree of less and equal pairs, so it takes log
  // depth wherever synthesis would pick a ripple compare for area
  function automatic logic is_less(input logic [CompareWidth-1:0] left,
                                   input logic [CompareWidth-1:0] right);
    logic [CompareWidth-1:0] less;
    logic [CompareWidth-1:0] equal;
    less  = ~left & right;
    equal = ~(left ^ right);
    for (int level = 0; level < $clog2(CompareWidth); level++) begin
      for (int group = 0; group < (CompareWidth >> (level + 1)); group++) begin
        less[group]  = less[2*group+1] | (equal[2*group+1] & less[2*group]);
        equal[group] = equal[2*group+1] & equal[2*group];
      end
    end
    return less[0];
  endfunction

  // The sign of index - reference from a compare of the low bits, so the
  // half-range test needs no subtraction
  function automatic logic is_newer(input logic [VecSeqWidth-1:0] index,
                                    input logic [VecSeqWidth-1:0] reference);
    logic borrow;
    borrow =
        is_less(CompareWidth'(index[VecSeqWidth-2:0]), CompareWidth'(reference[VecSeqWidth-2:0]));
    return (index != reference) && !(index[VecSeqWidth-1] ^ reference[VecSeqWidth-1] ^ borrow);
  endfunction

  // first + second == total without the carry chain, because the carry into
  // every bit is known once the bits below match
  function automatic logic sum_equals(input logic [VecSeqWidth-1:0] first,
                                      input logic [VecSeqWidth-1:0] second,
                                      input logic [VecSeqWidth-1:0] total);
    logic [VecSeqWidth-1:0] carry;
    carry[0] = 1'b0;
    for (int bit_index = 1; bit_index < VecSeqWidth; bit_index++) begin
      carry[bit_index] = (first[bit_index-1] & second[bit_index-1])
          | ((first[bit_index-1] | second[bit_index-1]) & ~total[bit_index-1]);
    end
    return ((first ^ second ^ total) == carry);
  endfunction

  logic          [       SETS-1:0]                                            valid_q;
  logic          [       SETS-1:0]                                            open_q;
  logic          [       SETS-1:0]                                            gone_q;
  logic          [       SETS-1:0][    VecSeqWidth-1:0]                       index_q;
  gmb_vec_cfg_t  [       SETS-1:0]                                            cfg_q;
  gmb_vec_mask_t [       SETS-1:0]                                            present_q;
  logic          [       SETS-1:0][       VecLines-1:0][VecAreaAddrWidth-1:0] base_q;
  logic          [       SETS-1:0][   PendingWidth-1:0]                       pending_q;
  logic          [       SETS-1:0]                                            first_done_q;
  logic          [       SETS-1:0][VecTimeoutWidth-1:0]                       age_q;
  logic          [VecSeqWidth-1:0]                                            last_closed_q;
  logic                                                                       last_closed_valid_q;
  logic          [   VecLines-1:0][   MissingWidth-1:0]                       missing_pending_q;

  logic          [       SETS-1:0]                                            opening;
  logic          [       SETS-1:0]                                            joining;
  gmb_vec_mask_t [       SETS-1:0]                                            set_present;
  gmb_vec_mask_t [       SETS-1:0]                                            present_next;
  logic          [       SETS-1:0]                                            timed_out;
  gmb_vec_mask_t [       SETS-1:0]                                            joined_present;
  logic          [       SETS-1:0]                                            complete_now;
  logic          [       SETS-1:0]                                            complete_joined;
  logic          [       SETS-1:0]                                            stall_pick;
  logic          [       SETS-1:0]                                            stale_pick;
  logic          [       SETS-1:0]                                            closing;
  logic          [       SETS-1:0][           SETS-1:0]                       newer_than_q;
  logic          [       SETS-1:0][           SETS-1:0]                       newer_than;
  logic          [       SETS-1:0]                                            opened_q;
  logic          [   VecLines-1:0][    VecSeqWidth-1:0]                       last_offset;
  logic          [VecSeqWidth-1:0]                                            opened_index_q;
  logic          [       SETS-1:0]                                            opened_newer;
  logic          [       SETS-1:0]                                            opened_older;
  logic          [       SETS-1:0]                                            newer_last;
  logic                                                                       zero_newer_last;
  logic          [       SETS-1:0]                                            oldest_open;
  logic          [       SETS-1:0]                                            releasing;
  logic          [VecSeqWidth-1:0]                                            closed_index;
  logic                                                                       closed_update;
  logic          [   VecLines-1:0][   MissingWidth-1:0]                       missing_add;

  logic          [      Cases-1:0]                                            case_pick;
  logic          [      Cases-1:0][           SETS-1:0]                       case_closing;
  logic          [      Cases-1:0][           SETS-1:0]                       case_newest;
  logic          [      Cases-1:0][    VecSeqWidth-1:0]                       case_index;
  logic          [      Cases-1:0]                                            case_newer;
  logic          [      Cases-1:0]                                            case_update;
  logic          [      Cases-1:0][       VecLines-1:0][    MissingWidth-1:0] case_missing;

  // Lookup
  always_comb begin
    set_in_hit = 1'b0;
    set_in_hit_id = '0;
    set_in_hit_vectored = 1'b0;
    set_in_hit_taken = 1'b0;
    set_in_free_id = '0;
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      if (valid_q[entry] && open_q[entry] && sum_equals(
              index_q[entry], ctl_buf_offset[in_set_line], in_set_user
          )) begin
        set_in_hit = 1'b1;
        set_in_hit_id = SetWidth'(entry);
        set_in_hit_vectored = cfg_q[entry].vec_mask[in_set_line];
        set_in_hit_taken = present_q[entry][in_set_line];
      end
    end
    for (int entry = SETS - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        set_in_free_id = SetWidth'(entry);
      end
    end
  end

  assign set_in_full = (&valid_q) || ($countones(open_q) >= OpenMax);
  // The index minus the last closed one is TUSER minus the line's offset and
  // the last closed index, so the sum of the two is formed per line from
  // flops and ports, ahead of the TID select.
  for (genvar line = 0; line < VecLines; line++) begin : g_newer
    assign last_offset[line] = ctl_buf_offset[line] + last_closed_q;
  end

  assign set_in_newer = !last_closed_valid_q || is_newer(in_set_user, last_offset[in_set_line]);

  // LOG2N is 9 to 13, so a member has at least 256 tones and never ends at
  // its first tone. A set therefore never closes in the cycle it opens, and
  // closures work from the registered entries alone, away from the input.
  assign set_open_q = open_q;
  assign set_cfg_q = cfg_q;
  assign set_present_q = present_q;

  // Entries as seen this cycle, a new set included
  for (genvar entry = 0; entry < SETS; entry++) begin : g_view
    assign opening[entry] = in_set_open && (set_in_free_id == SetWidth'(entry));
    assign joining[entry] = in_set_join && (in_set_join_id == SetWidth'(entry));
    assign set_valid[entry] = valid_q[entry] || opening[entry];
    assign set_open[entry] = open_q[entry] || opening[entry];
    assign set_index[entry] = opening[entry] ? in_set_index : index_q[entry];
    assign set_present[entry] = opening[entry] ? '0 : present_q[entry];
    assign set_base[entry] = base_q[entry];
    assign set_pending[entry] = pending_q[entry];
    assign set_first_done[entry] = first_done_q[entry];

    assign present_next[entry] = set_present[entry]
        | (joining[entry] ? gmb_vec_mask_t'(1 << in_set_join_line) : '0);
  end

  // Closures for each input case
  // The input adds at most one closure in a cycle, by a join, a stall or a
  // stale set, and these never meet (the checker asserts it). We work out the
  // closures, the newest closed index and the missing lines of every case
  // from the registered entries, so the input only picks a case. This keeps
  // the set lookup of a first tone off the compares behind last_closed_q.
  always_comb begin
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      joined_present[entry] = present_q[entry]
          | ((in_set_join_id == SetWidth'(entry)) ? gmb_vec_mask_t'(1 << in_set_join_line) : '0);
      timed_out[entry] = (ctl_buf_timeout != '0) &&
          !is_less(CompareWidth'(age_q[entry]), CompareWidth'(ctl_buf_timeout));
      complete_now[entry] = (present_q[entry] == cfg_q[entry].vec_mask);
      complete_joined[entry] = (joined_present[entry] == cfg_q[entry].vec_mask);
      stall_pick[entry] = (in_set_stall_id == SetWidth'(entry));
      stale_pick[entry] = oldest_open[entry] && (present_q[entry] == '0);

      case_closing[CaseNone][entry] = open_q[entry] && (timed_out[entry] || complete_now[entry]);
      case_closing[CaseJoin][entry] = open_q[entry] && (timed_out[entry] || complete_joined[entry]);
      case_closing[CaseStall][entry] = case_closing[CaseNone][entry]
          || (open_q[entry] && stall_pick[entry]);
      case_closing[CaseStale][entry] = case_closing[CaseNone][entry]
          || (open_q[entry] && stale_pick[entry]);
    end
  end

  // Set order and the last closed index
  always_comb begin
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      newer_last[entry] = is_newer(index_q[entry], last_closed_q);
    end
    zero_newer_last = is_newer('0, last_closed_q);

    for (int unsigned entry = 0; entry < SETS; entry++) begin
      oldest_open[entry] = open_q[entry];
      for (int unsigned other = 0; other < SETS; other++) begin
        if (open_q[other] && newer_than[entry][other]) begin
          oldest_open[entry] = 1'b0;
        end
      end
    end
  end

  // Newest closed index of each case
  // With no newest closer the index reads 0, as a plain priority mux gives.
  always_comb begin
    for (int unsigned choice = 0; choice < Cases; choice++) begin
      for (int unsigned entry = 0; entry < SETS; entry++) begin
        case_newest[choice][entry] = case_closing[choice][entry];
        for (int unsigned other = 0; other < SETS; other++) begin
          if (case_closing[choice][other] && newer_than[other][entry]) begin
            case_newest[choice][entry] = 1'b0;
          end
        end
      end

      case_index[choice] = '0;
      case_newer[choice] = zero_newer_last;
      for (int unsigned entry = 0; entry < SETS; entry++) begin
        if (case_newest[choice][entry]) begin
          case_index[choice] = index_q[entry];
          case_newer[choice] = newer_last[entry];
        end
      end
      case_update[choice] = (|case_closing[choice]) && (!last_closed_valid_q || case_newer[choice]);
    end
  end

  // Lines counted missing in each case
  always_comb begin
    for (int unsigned choice = 0; choice < Cases; choice++) begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        case_missing[choice][line] = '0;
        for (int unsigned entry = 0; entry < SETS; entry++) begin
          if (case_closing[choice][entry] && cfg_q[entry].vec_mask[line]
              && !((choice == CaseJoin) ? joined_present[entry][line] : present_q[entry][line]))
          begin
            case_missing[choice][line] = case_missing[choice][line] + 1'b1;
          end
        end
      end
    end
  end

  // Case picked by the input
  assign case_pick[CaseJoin]  = in_set_join;
  assign case_pick[CaseStall] = in_set_stall_close;
  assign case_pick[CaseStale] = in_set_stale_close;
  assign case_pick[CaseNone]  = !(in_set_join || in_set_stall_close || in_set_stale_close);

  always_comb begin
    closing = '0;
    closed_index = '0;
    closed_update = 1'b0;
    missing_add = '0;
    for (int unsigned choice = 0; choice < Cases; choice++) begin
      if (case_pick[choice]) begin
        closing = closing | case_closing[choice];
        closed_index = closed_index | case_index[choice];
        closed_update = closed_update | case_update[choice];
        missing_add = missing_add | case_missing[choice];
      end
    end
  end

  // Entries given back
  for (genvar entry = 0; entry < SETS; entry++) begin : g_release
    assign releasing[entry] = valid_q[entry] && !open_q[entry]
        && ((present_q[entry] == '0) || gone_q[entry])
        && !(in_set_hold && in_set_hold_id == SetWidth'(entry));
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      open_q <= '0;
      gone_q <= '0;
      present_q <= '0;
      pending_q <= '0;
      first_done_q <= '0;
      age_q <= '0;
    end else if (drop) begin
      valid_q <= '0;
      open_q <= '0;
      gone_q <= '0;
      present_q <= '0;
      pending_q <= '0;
      first_done_q <= '0;
      age_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < SETS; entry++) begin
        if (opening[entry]) begin
          valid_q[entry] <= 1'b1;
          gone_q[entry] <= 1'b0;
          first_done_q[entry] <= 1'b0;
          age_q[entry] <= VecTimeoutWidth'(1);
        end else if (releasing[entry]) begin
          valid_q[entry] <= 1'b0;
        end else if (open_q[entry] && age_q[entry] != '1) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end

        open_q[entry] <= set_open[entry] && !closing[entry];
        present_q[entry] <= present_next[entry];

        if (out_set_release && out_set_release_id == SetWidth'(entry)) begin
          gone_q[entry] <= 1'b1;
        end

        if (out_set_handoff && out_set_handoff_id == SetWidth'(entry)) begin
          first_done_q[entry] <= 1'b1;
        end

        if (opening[entry]) begin
          pending_q[entry] <= PendingWidth'(joining[entry]);
        end else begin
          pending_q[entry] <= pending_q[entry] + PendingWidth'(joining[entry])
              - PendingWidth'(out_set_handoff && out_set_handoff_id == SetWidth'(entry));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      if (opening[entry]) begin
        index_q[entry] <= in_set_index;
        cfg_q[entry]   <= ctl_buf_cfg;
      end
      if (joining[entry]) begin
        base_q[entry][in_set_join_line] <= in_set_join_base;
      end
    end
  end

  // Order between every two entries
  // Kept in flops, because the compares of every pair would otherwise lead
  // every closure. The entry opened in the cycle before gets its row and
  // column from the indexes then, which keeps the arriving index off these
  // flops. Like the indexes, the order is not reset and is read only for
  // valid entries.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= '0;
    end else begin
      opened_q <= opening;
    end
  end

  // The opened entry's index, kept beside its entry so that no select over
  // the entries leads the compares below
  always_ff @(posedge clk) begin
    if (in_set_open) begin
      opened_index_q <= in_set_index;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      opened_newer[entry] = is_newer(opened_index_q, index_q[entry]);
      opened_older[entry] = is_newer(index_q[entry], opened_index_q);
    end
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      for (int unsigned other = 0; other < SETS; other++) begin
        if (entry == other) begin
          newer_than[entry][other] = 1'b0;
        end else if (opened_q[entry]) begin
          newer_than[entry][other] = opened_newer[other];
        end else if (opened_q[other]) begin
          newer_than[entry][other] = opened_older[entry];
        end else begin
          newer_than[entry][other] = newer_than_q[entry][other];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|opened_q) begin
      newer_than_q <= newer_than;
    end
  end

  // Last closed index, which never moves back, so a set closed late by its
  // time-out cannot reopen the indexes after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_closed_valid_q <= 1'b0;
      last_closed_q <= '0;
    end else if (drop) begin
      last_closed_valid_q <= 1'b0;
      last_closed_q <= '0;
    end else if (closed_update) begin
      last_closed_valid_q <= 1'b1;
      last_closed_q <= closed_index;
    end
  end

  // Missing lines, one pulse per line and cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_pending_q <= '0;
    end else begin
      for (int unsigned line = 0; line < VecLines; line++) begin
        missing_pending_q[line] <= missing_pending_q[line] + missing_add[line]
            - MissingWidth'(missing_pending_q[line] != '0);
      end
    end
  end

  for (genvar line = 0; line < VecLines; line++) begin : g_missing
    assign set_ctl_missing[line] = (missing_pending_q[line] != '0);
  end

endmodule
