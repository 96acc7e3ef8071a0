// Proof harness for the vectoring buffer with symbols of 2 to 8 tones

module gmb_vec_buffer_formal
  import gmb_vec_pkg::*;
#(
    parameter  bit          ORDER       = 1'b1,
    parameter  int unsigned TONES_MAX   = 8,
    parameter  int unsigned SET_TIMEOUT = 6,
    localparam int unsigned CountWidth  = 6,
    localparam int unsigned SetWidth    = $clog2(16 + 4)
) (
    input logic clk,
    input logic rst_n,

    input logic                      s_tvalid,
    input logic [  VecLineWidth-1:0] s_tid,
    input logic [VecUsUserWidth-1:0] s_tuser,
    input logic                      s_tlast,

    input gmb_vec_mask_t                     vec_mask,
    input logic          [VecLog2nWidth-1:0] log2n,

    input logic ctl_buf_flush,

    input logic                         mat_buf_sym_ready,
    input logic                         mat_buf_rd_valid,
    input logic                         mat_buf_rd_last,
    input logic [VecFlushDropWidth-1:0] mat_buf_flush_drop,
    input logic                         mat_buf_out_idle,

    input logic track_pick
);

  logic                                                     s_tready;
  logic                                                     buf_ctl_flush_busy;
  logic                                                     buf_ctl_flush_done;
  logic                                                     buf_mat_sym_valid;
  gmb_vec_sym_t                                             buf_mat_sym;
  logic                [VecLines-1:0][2*VecUsPartWidth-1:0] buf_mat_rd_data;
  gmb_vec_buf_events_t                                      buf_ctl_events;

  // Only the fields that steer the buffer are free. The set offsets are zero
  // and the time-out is fixed, to keep the unrolling small. Tone data plays
  // no part in the order, so it is tied off.
  gmb_vec_cfg_t                                             ctl_buf_cfg;
  gmb_vec_live_t                                            ctl_buf_live;

  always_comb begin
    ctl_buf_cfg              = '0;
    ctl_buf_cfg.vec_mask     = vec_mask;
    ctl_buf_cfg.log2n        = log2n;
    ctl_buf_live             = '0;
    ctl_buf_live.set_timeout = VecTimeoutWidth'(SET_TIMEOUT);
  end

  gmb_vec_buffer #(
      .PART_WIDTH(VecUsPartWidth),
      .USER_WIDTH(VecUsUserWidth),
      .HAS_REF   (1'b1)
  ) u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_tvalid          (s_tvalid),
      .s_tready          (s_tready),
      .s_tdata           ('0),
      .s_tid             (s_tid),
      .s_tuser           (s_tuser),
      .s_tlast           (s_tlast),
      .ctl_buf_cfg       (ctl_buf_cfg),
      .ctl_buf_live      (ctl_buf_live),
      .ctl_buf_flush     (ctl_buf_flush),
      .buf_ctl_flush_busy(buf_ctl_flush_busy),
      .buf_ctl_flush_done(buf_ctl_flush_done),
      .buf_mat_sym_valid (buf_mat_sym_valid),
      .mat_buf_sym_ready (mat_buf_sym_ready),
      .buf_mat_sym       (buf_mat_sym),
      .mat_buf_rd_valid  (mat_buf_rd_valid),
      .mat_buf_rd_tone   ('0),
      .mat_buf_rd_last   (mat_buf_rd_last),
      .buf_mat_rd_data   (buf_mat_rd_data),
      .mat_buf_flush_drop(mat_buf_flush_drop),
      .mat_buf_out_idle  (mat_buf_out_idle),
      .buf_ctl_events    (buf_ctl_events)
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

  // Configuration fixed after reset, sizes of 2, 4 or 8 tones
  gmb_vec_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    cfg_q <= ctl_buf_cfg;
  end

  always_comb begin
    assume (ctl_buf_cfg.log2n >= 4'd2 && ctl_buf_cfg.log2n <= 4'd4);
    if (!first_cycle_q) begin
      assume (ctl_buf_cfg == cfg_q);
    end
  end

  // Input stream: held while not taken, at most TONES_MAX tones a symbol
  logic                      in_wait_q;
  logic [  VecLineWidth-1:0] in_tid_q;
  logic [VecUsUserWidth-1:0] in_user_q;
  logic                      in_last_q;
  logic [    CountWidth-1:0] in_count_q;
  logic                      in_open_q;
  logic                      take;

  assign take = s_tvalid && s_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wait_q  <= 1'b0;
      in_count_q <= '0;
      in_open_q  <= 1'b0;
    end else begin
      in_wait_q <= s_tvalid && !s_tready;
      if (take) begin
        in_count_q <= s_tlast ? '0 : in_count_q + 1'b1;
        in_open_q  <= !s_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_tvalid) begin
      in_tid_q  <= s_tid;
      in_user_q <= s_tuser;
      in_last_q <= s_tlast;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!s_tvalid && !mat_buf_sym_ready && !mat_buf_rd_valid);
    end
    if (in_wait_q) begin
      assume (s_tvalid && s_tid == in_tid_q && s_tuser == in_user_q && s_tlast == in_last_q);
    end
    if (s_tvalid && in_open_q) begin
      assume (s_tid == in_tid_q && s_tuser == in_user_q);
    end
    if (s_tvalid && 32'(in_count_q) + 1 >= TONES_MAX) begin
      assume (s_tlast);
    end
  end

  // Flush commands come in any cycle after reset
  always_comb begin
    if (!rst_n) begin
      assume (!ctl_buf_flush);
    end
  end

  // Matrix: reads the symbol it took, every other cycle at most, and takes the
  // next one at its last read at the earliest. It may mark any read as the
  // last, which covers the early last read after a flush command. Its drop
  // count comes only in the cycle after a command and counts symbols taken
  // since the command before, each once.
  logic                  reading_q;
  logic                  read_q;
  logic                  flush_q;
  logic [CountWidth-1:0] taken_q;
  logic                  handoff;

  assign handoff = buf_mat_sym_valid && mat_buf_sym_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      read_q    <= 1'b0;
      flush_q   <= 1'b0;
      taken_q   <= '0;
    end else begin
      read_q  <= mat_buf_rd_valid;
      flush_q <= ctl_buf_flush;
      taken_q <= (flush_q ? '0 : taken_q) + CountWidth'(handoff);
      if (handoff) begin
        reading_q <= 1'b1;
      end else if (mat_buf_rd_valid && mat_buf_rd_last) begin
        reading_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (mat_buf_rd_valid) begin
      assume (reading_q && !read_q);
    end
    if (mat_buf_rd_last) begin
      assume (mat_buf_rd_valid);
    end
    if (mat_buf_sym_ready) begin
      assume (!reading_q || (mat_buf_rd_valid && mat_buf_rd_last));
    end
    if (!flush_q) begin
      assume (mat_buf_flush_drop == '0);
    end else begin
      assume (CountWidth'(mat_buf_flush_drop) <= taken_q);
    end
  end

  // Symbols taken and not yet handed to the matrix. A flush drop forgets them,
  // and no symbol starts or leaves in the drop cycle.
  logic [CountWidth-1:0] outstanding_q;
  logic                  first_take;
  logic                  drop;

  assign first_take = take && !in_open_q;
  assign drop = u_buffer.drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (drop) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(first_take) - CountWidth'(handoff);
    end
  end

  // Tracked symbol
  logic                         track_armed_q;
  logic                         track_done_q;
  logic                         track_closed_q;
  logic [       CountWidth-1:0] track_ahead_q;
  logic [     VecLineWidth-1:0] track_line_q;
  logic [   VecUsUserWidth-1:0] track_user_q;
  logic [VecToneCountWidth-1:0] track_tones_q;
  logic                         track_here;

  assign track_here = track_armed_q && !track_done_q && (track_ahead_q == '0) && handoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_armed_q  <= 1'b0;
      track_done_q   <= 1'b0;
      track_closed_q <= 1'b0;
      track_ahead_q  <= '0;
    end else begin
      if (drop && track_armed_q) begin
        track_done_q <= 1'b1;
      end else if (first_take && track_pick && !track_armed_q) begin
        track_armed_q  <= 1'b1;
        track_ahead_q  <= outstanding_q - CountWidth'(handoff);
        track_closed_q <= s_tlast;
      end else if (track_armed_q && !track_done_q) begin
        if (track_here) begin
          track_done_q <= 1'b1;
        end else if (handoff) begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
        if (take && !track_closed_q && s_tlast) begin
          track_closed_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_take && track_pick && !track_armed_q) begin
      track_line_q <= s_tid;
      track_user_q <= s_tuser;
    end
    if (take && s_tlast && (!track_armed_q ? track_pick : !track_closed_q)) begin
      track_tones_q <= VecToneCountWidth'(in_count_q) + 1'b1;
    end
  end

  // Flush-drop pulses owed: one per symbol not handed at a drop, plus the
  // matrix's count, paid one per cycle
  logic [7:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (drop ? 8'(outstanding_q) : '0) + 8'(mat_buf_flush_drop)
          - 8'(buf_ctl_events.flush_drop);
    end
  end

  // Head decided, its set closed, and not offered. The offer is owed in the
  // cycle after it is also stored, except in a flush command cycle and while
  // the flush is busy.
  logic                head_due;
  logic                head_stored;
  logic                offer_wait_q;
  logic [SetWidth-1:0] head_set;

  assign head_set = u_buffer.slot_set_q[u_buffer.order_head];
  assign head_due = u_buffer.order_valid && u_buffer.slot_decided_q[u_buffer.order_head]
      && (!u_buffer.slot_member_q[u_buffer.order_head] || !u_buffer.set_open[head_set])
      && !buf_mat_sym_valid;
  assign head_stored = u_buffer.slot_stored_q[u_buffer.order_head]
      && (!u_buffer.slot_member_q[u_buffer.order_head] || u_buffer.set_stored[head_set]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait_q <= 1'b0;
    end else begin
      offer_wait_q <= head_due && head_stored && !u_buffer.flush_busy_q;
    end
  end

  // Properties
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      if (ORDER) begin
        if (handoff) begin
          assert (outstanding_q != '0);
        end
        assert (buf_ctl_events.flush_drop == (owed_q != '0));
        if (track_here) begin
          assert (track_closed_q);
          assert (buf_mat_sym.line == track_line_q);
          assert (buf_mat_sym.user == track_user_q);
          assert (buf_mat_sym.tones == track_tones_q);
        end
      end else begin
        if (offer_wait_q && !ctl_buf_flush && !u_buffer.flush_busy_q) begin
          assert (buf_mat_sym_valid || !head_due);
        end
      end
    end
  end

endmodule
