// Vectoring buffer set table
//
// Eight entries, each an open or closed set with the configuration it
// captured, its members' lines and area bases, and the members still waiting
// for the matrix. At most four sets are open. A set closes when it is
// complete, when it times out, or on a stall while it holds the head. Closed
// sets keep their entry until their members' storage is freed, or until the
// cycle after their closure when they never got a member.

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
    input  logic [ VecSeqWidth-1:0] in_set_index,
    input  logic [VecLineWidth-1:0] in_set_line,
    output logic                    set_in_hit,
    output logic [    SetWidth-1:0] set_in_hit_id,
    output logic                    set_in_hit_vectored,
    output logic                    set_in_hit_taken,
    output logic                    set_in_newer,
    output logic                    set_in_full,
    output logic [    SetWidth-1:0] set_in_free_id,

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
    output gmb_vec_cfg_t  [SETS-1:0]                                               set_cfg,
    output gmb_vec_mask_t [SETS-1:0]                                               set_present,
    output logic          [SETS-1:0][          VecLines-1:0][VecAreaAddrWidth-1:0] set_base,
    output logic          [SETS-1:0][$clog2(VecLines+1)-1:0]                       set_pending,
    output logic          [SETS-1:0]                                               set_first_done,
    output logic          [SETS-1:0]                                               set_open_q,
    output gmb_vec_cfg_t  [SETS-1:0]                                               set_cfg_q,

    output gmb_vec_mask_t set_ctl_missing
);

  localparam int unsigned PendingWidth = $clog2(VecLines + 1);
  localparam int unsigned MissingWidth = 4;
  localparam int unsigned OpenMax = 4;
  localparam logic [VecSeqWidth-1:0] HalfRange = VecSeqWidth'(1 << (VecSeqWidth - 1));

  function automatic logic is_newer(input logic [VecSeqWidth-1:0] index,
                                    input logic [VecSeqWidth-1:0] reference);
    logic [VecSeqWidth-1:0] step;
    step = index - reference;
    return (step != '0) && (step < HalfRange);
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
  gmb_vec_mask_t [       SETS-1:0]                                            present_next;
  logic          [       SETS-1:0]                                            timed_out;
  logic          [       SETS-1:0]                                            close_direct;
  logic          [       SETS-1:0]                                            closing;
  logic          [       SETS-1:0][           SETS-1:0]                       newer_than;
  logic          [       SETS-1:0]                                            newest_closer;
  logic          [       SETS-1:0]                                            oldest_open;
  logic          [       SETS-1:0]                                            releasing;
  logic          [VecSeqWidth-1:0]                                            closed_index;
  logic                                                                       any_closing;
  logic          [   VecLines-1:0][   MissingWidth-1:0]                       missing_add;

  // Lookup
  always_comb begin
    set_in_hit = 1'b0;
    set_in_hit_id = '0;
    set_in_hit_vectored = 1'b0;
    set_in_hit_taken = 1'b0;
    set_in_free_id = '0;
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      if (valid_q[entry] && open_q[entry] && index_q[entry] == in_set_index) begin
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
  assign set_in_newer = !last_closed_valid_q || is_newer(in_set_index, last_closed_q);

  // LOG2N is 9 to 13, so a member has at least 256 tones and never ends at
  // its first tone. A set therefore never closes in the cycle it opens, and
  // closures work from the registered entries alone, away from the input.
  assign set_open_q = open_q;
  assign set_cfg_q = cfg_q;

  // Entries as seen this cycle, a new set included
  for (genvar entry = 0; entry < SETS; entry++) begin : g_view
    assign opening[entry] = in_set_open && (set_in_free_id == SetWidth'(entry));
    assign joining[entry] = in_set_join && (in_set_join_id == SetWidth'(entry));
    assign set_valid[entry] = valid_q[entry] || opening[entry];
    assign set_open[entry] = open_q[entry] || opening[entry];
    assign set_index[entry] = opening[entry] ? in_set_index : index_q[entry];
    assign set_cfg[entry] = opening[entry] ? ctl_buf_cfg : cfg_q[entry];
    assign set_present[entry] = opening[entry] ? '0 : present_q[entry];
    assign set_base[entry] = base_q[entry];
    assign set_pending[entry] = pending_q[entry];
    assign set_first_done[entry] = first_done_q[entry];

    assign present_next[entry] = set_present[entry]
        | (joining[entry] ? gmb_vec_mask_t'(1 << in_set_join_line) : '0);
    assign timed_out[entry] = open_q[entry] && (ctl_buf_timeout != '0)
        && (age_q[entry] >= ctl_buf_timeout);
    assign close_direct[entry] = open_q[entry] && (timed_out[entry]
        || (present_next[entry] == cfg_q[entry].vec_mask)
        || (in_set_stall_close && in_set_stall_id == SetWidth'(entry))
        || (in_set_stale_close && oldest_open[entry] && present_q[entry] == '0));
  end

  // Closures and the newest closed index
  always_comb begin
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      for (int unsigned other = 0; other < SETS; other++) begin
        newer_than[entry][other] = (entry != other) && is_newer(index_q[entry], index_q[other]);
      end
    end
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      oldest_open[entry] = open_q[entry];
      for (int unsigned other = 0; other < SETS; other++) begin
        if (open_q[other] && newer_than[entry][other]) begin
          oldest_open[entry] = 1'b0;
        end
      end
    end
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      closing[entry] = close_direct[entry];
      newest_closer[entry] = close_direct[entry];
      for (int unsigned other = 0; other < SETS; other++) begin
        if (close_direct[other] && newer_than[other][entry]) begin
          newest_closer[entry] = 1'b0;
        end
      end
    end
    any_closing  = |close_direct;
    closed_index = '0;
    for (int unsigned entry = 0; entry < SETS; entry++) begin
      if (newest_closer[entry]) begin
        closed_index = index_q[entry];
      end
    end
  end

  // Lines counted missing at each closure
  always_comb begin
    for (int unsigned line = 0; line < VecLines; line++) begin
      missing_add[line] = '0;
      for (int unsigned entry = 0; entry < SETS; entry++) begin
        if (closing[entry] && cfg_q[entry].vec_mask[line] && !present_next[entry][line]) begin
          missing_add[line] = missing_add[line] + 1'b1;
        end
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

  // Last closed index, which never moves back, so a set closed late by its
  // time-out cannot reopen the indexes after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_closed_valid_q <= 1'b0;
      last_closed_q <= '0;
    end else if (drop) begin
      last_closed_valid_q <= 1'b0;
      last_closed_q <= '0;
    end else if (any_closing && (!last_closed_valid_q || is_newer(
            closed_index, last_closed_q
        ))) begin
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
