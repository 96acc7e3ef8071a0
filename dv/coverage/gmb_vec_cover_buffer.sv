// Cover points of a vectoring buffer: set outcomes and symbol verdicts
module gmb_vec_cover_buffer
  import gmb_vec_pkg::*;
#(
    parameter int unsigned USER_WIDTH = VecUsUserWidth
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_tvalid,
    input logic                    s_tready,
    input logic [VecLineWidth-1:0] s_tid,
    input logic [  USER_WIDTH-1:0] s_tuser,
    input logic                    s_tlast,

    input logic                buf_mat_sym_valid,
    input logic                mat_buf_sym_ready,
    input gmb_vec_sym_t        buf_mat_sym,
    input logic                buf_ctl_flush_done,
    input gmb_vec_buf_events_t buf_ctl_events,
    input logic                in_stall_close
);

  // Hits by name. The first hit of each point is printed at once, so a run
  // that stops on a failure still shows what it reached, and the rest at the end.
  longint hits[string];
  bit shown[string];

  function automatic void hit(input string name, input longint amount = 1);
    if (amount == 0) return;
    if (!shown.exists(name)) begin
      $display("GMB-COVER %s 1", name);
      shown[name] = 1'b1;
      amount--;
    end
    hits[name] += amount;
  endfunction

  final begin
    foreach (hits[name]) $display("GMB-COVER %s %0d", name, hits[name]);
  end

  initial begin
    hits["vec_set_complete"] = 0;
    hits["vec_set_closed_timeout"] = 0;
    hits["vec_set_closed_stall"] = 0;
    hits["vec_sym_late"] = 0;
    hits["vec_sym_duplicate"] = 0;
    hits["vec_sym_wrong_size"] = 0;
    hits["vec_sym_cut"] = 0;
  end

  // Input symbols
  int unsigned tones_in_symbol;
  int unsigned last_tones[VecLines];
  bit last_duplicate[VecLines];
  int unsigned stored[int unsigned];
  int unsigned stall_closures_owed;
  bit stall_close_seen;

  int unsigned out_key;
  assign out_key = symbol_key(buf_mat_sym.line, buf_mat_sym.user[VecSeqWidth-1:0]);

  function automatic int unsigned symbol_key(input logic [VecLineWidth-1:0] line,
                                             input logic [VecSeqWidth-1:0] seq);
    return int'({line, seq});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tones_in_symbol <= 0;
      stall_closures_owed <= 0;
      stall_close_seen <= 1'b0;
      stored.delete();
      for (int line = 0; line < VecLines; line++) begin
        last_tones[line] <= 0;
        last_duplicate[line] <= 1'b0;
      end
    end else begin
      // A symbol counts as stored from its last tone until the matrix takes it
      if (s_tvalid && s_tready) begin
        if (s_tlast) begin
          automatic int unsigned key = symbol_key(s_tid, s_tuser[VecSeqWidth-1:0]);
          last_tones[s_tid] <= tones_in_symbol + 1;
          last_duplicate[s_tid] <= stored.exists(key) && stored[key] > 0;
          if (stored.exists(key)) stored[key]++;
          else stored[key] = 1;
          tones_in_symbol <= 0;
        end else begin
          tones_in_symbol <= tones_in_symbol + 1;
        end
      end

      if (buf_mat_sym_valid && mat_buf_sym_ready) begin
        if (stored.exists(out_key) && stored[out_key] > 0) stored[out_key]--;
        if (buf_mat_sym.in_set && buf_mat_sym.set_first) begin
          if (buf_mat_sym.complete) begin
            hit("vec_set_complete");
          end else if (stall_closures_owed > 0) begin
            hit("vec_set_closed_stall");
            stall_closures_owed <= stall_closures_owed - 1;
          end else begin
            hit("vec_set_closed_timeout");
          end
        end
      end

      // A flush drops every stored symbol at once
      if (buf_ctl_flush_done) stored.delete();

      // One closure per stall, however long the stall lasts
      stall_close_seen <= in_stall_close;
      if (in_stall_close && !stall_close_seen) stall_closures_owed <= stall_closures_owed + 1;

      // Late verdicts split by whether a symbol of the same seq was still stored
      for (int line = 0; line < VecLines; line++) begin
        if (buf_ctl_events.late[line]) begin
          if (last_duplicate[line]) hit("vec_sym_duplicate");
          else hit("vec_sym_late");
        end
        if (buf_ctl_events.size[line]) begin
          if (last_tones[line] > VecTonesMax || tones_in_symbol >= VecTonesMax) hit("vec_sym_cut");
          else hit("vec_sym_wrong_size");
        end
      end
    end
  end

endmodule

bind gmb_vec_buffer gmb_vec_cover_buffer #(
    .USER_WIDTH(USER_WIDTH)
) u_gmb_vec_cover_buffer (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_tvalid          (s_tvalid),
    .s_tready          (s_tready),
    .s_tid             (s_tid),
    .s_tuser           (s_tuser),
    .s_tlast           (s_tlast),
    .buf_mat_sym_valid (buf_mat_sym_valid),
    .mat_buf_sym_ready (mat_buf_sym_ready),
    .buf_mat_sym       (buf_mat_sym),
    .buf_ctl_flush_done(buf_ctl_flush_done),
    .buf_ctl_events    (buf_ctl_events),
    .in_stall_close    (in_stall_close)
);
