// Framer buffer read side toward the FFT engine
//
// The head of the commit queue is skipped if its line has moved to a new
// generation, or else started once the FEQ has a descriptor slot. A started
// symbol is read one word per cycle into a small prefetch FIFO, which feeds
// the AXI output register. Buffer writes and table accesses win their RAM, so
// the read engine issues only while the FIFO has a place for the data. Buffer
// reads are decided a cycle ahead, because the RAM port is registered.

module gmb_frm_buffer_read
  import gmb_pkg::*;
  import gmb_frm_buffer_pkg::*;
#(
    parameter  int unsigned NUM_LINES    = 1,
    parameter  int unsigned LOG2N_MAX    = 14,
    localparam int unsigned PtrWidth     = LOG2N_MAX,
    localparam int unsigned BufAddrWidth = $clog2(NUM_LINES << LOG2N_MAX),
    localparam int unsigned RefAddrWidth = $clog2(NUM_LINES << (LOG2N_MAX - 1))
) (
    input logic clk,
    input logic rst_n,

    input logic            [NUM_LINES-1:0] ctl_buf_soft_reset,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    // Commit queue
    input  logic             que_rd_head_valid,
    input  gmb_desc_t        que_rd_head,
    output logic             rd_que_pop,
    output logic             rd_que_start,
    output gmb_buf_release_t rd_buf_sent,
    output gmb_buf_release_t rd_buf_skipped,

    // Descriptors
    output logic      buf_feq_desc_valid,
    output gmb_desc_t buf_feq_desc,
    input  logic      feq_buf_desc_ready,

    // Buffer RAM
    input  logic                    wr_ram_write_s1,
    output logic                    rd_ram_read_next,
    output logic [BufAddrWidth-1:0] rd_ram_addr_next,
    input  logic [BufWordWidth-1:0] ram_rd_data,

    // Reference RAM
    input  logic                    ref_rd_grant,
    output logic                    rd_ref_read,
    output logic [RefAddrWidth-1:0] rd_ref_addr,
    input  logic [RefWordWidth-1:0] ref_rd_data,

    // FFT out stream
    output logic                             m_fft_tvalid,
    input  logic                             m_fft_tready,
    output logic [         BufWordWidth-1:0] m_fft_tdata,
    output logic [            LineWidth-1:0] m_fft_tid,
    output logic [$bits(gmb_fft_user_t)-1:0] m_fft_tuser,
    output logic                             m_fft_tlast
);

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchFillWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned RefPtrWidth = LOG2N_MAX - 1;
  localparam int unsigned InFlightWidth = 2;

  typedef struct packed {
    logic [BufWordWidth-1:0] data;
    logic                    last;
    logic [LineWidth-1:0]    line;
    gmb_fft_user_t           user;
  } fft_beat_t;

  function automatic logic [PtrWidth-1:0] symbol_words(input logic [Log2nWidth-1:0] log2n);
    return PtrWidth'(1) << (log2n - Log2nWidth'(1));
  endfunction

  logic          [        NUM_LINES-1:0][     PtrWidth-1:0] read_ptr_q;
  logic          [        NUM_LINES-1:0][InFlightWidth-1:0] in_flight_q;
  logic                                                     head_in_flight;
  logic          [         GenWidth-1:0]                    head_gen;
  logic                                                     head_soft_reset;
  logic          [         PtrWidth-1:0]                    head_ptr;
  logic                                                     head_stale;
  logic                                                     head_skip;
  logic                                                     head_start;

  logic                                                     engine_active_q;
  logic                                                     engine_ref_q;
  logic          [        LineWidth-1:0]                    engine_line_q;
  logic          [         PtrWidth-1:0]                    engine_addr_q;
  logic          [         PtrWidth-1:0]                    engine_left_q;
  gmb_fft_user_t                                            engine_user_q;
  logic                                                     engine_active_next;
  logic                                                     engine_ref_next;
  logic          [        LineWidth-1:0]                    engine_line_next;
  logic          [         PtrWidth-1:0]                    engine_addr_next;
  logic          [         PtrWidth-1:0]                    engine_left_next;
  logic                                                     engine_last;
  logic                                                     engine_issue;
  logic                                                     ref_issue;
  logic                                                     data_issue_q;
  logic                                                     data_issue_next;
  logic          [PrefetchFillWidth-1:0]                    prefetch_fill_next;
  logic                                                     prefetch_room_next;

  logic                                                     issued_s1;
  logic                                                     issued_ref_s1;
  logic                                                     issued_last_s1;
  logic          [        LineWidth-1:0]                    issued_line_s1;
  gmb_fft_user_t                                            issued_user_s1;
  logic          [     BufWordWidth-1:0]                    ref_word_s1;

  fft_beat_t                                                prefetch_in;
  fft_beat_t                                                prefetch_out;
  logic                                                     prefetch_valid;
  logic                                                     prefetch_ready;
  logic                                                     prefetch_in_ready;
  logic          [PrefetchFillWidth-1:0]                    prefetch_fill;
  logic                                                     prefetch_room;
  logic                                                     out_load;
  gmb_fft_user_t                                            out_user_q;
  logic                                                     out_handshake;

  // Queue head
  always_comb begin
    head_gen        = '0;
    head_soft_reset = 1'b0;
    head_ptr        = '0;
    head_in_flight  = 1'b0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (que_rd_head.line == LineWidth'(l)) begin
        head_gen        = tim_ctl_status[l].gen;
        head_soft_reset = ctl_buf_soft_reset[l];
        head_ptr        = read_ptr_q[l];
        head_in_flight  = (in_flight_q[l] != '0);
      end
    end
  end

  // A soft reset in this very cycle also makes the head stale, because the
  // generation in the status moves only on the next edge.
  assign head_stale = (que_rd_head.tag.gen != head_gen) || head_soft_reset;

  // A stale data symbol waits until the line's symbols in flight are sent,
  // because its space must come back after theirs to keep the region's free
  // space in one piece behind the read pointer.
  assign head_skip = que_rd_head_valid && head_stale
      && (que_rd_head.tag.ref_sym || !head_in_flight);
  assign head_start = que_rd_head_valid && !head_stale && !engine_active_q && feq_buf_desc_ready;

  assign rd_que_pop = head_skip || head_start;
  assign rd_que_start = head_start;
  assign buf_feq_desc_valid = head_start;
  assign buf_feq_desc = que_rd_head;

  // Read pointers follow each line's data symbols in commit order
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_read_ptr
    logic advance;
    logic started;
    logic sent;

    assign advance = rd_que_pop && !que_rd_head.tag.ref_sym && (que_rd_head.line == LineWidth'(l));
    assign started = advance && head_start;
    assign sent = rd_buf_sent.valid && !rd_buf_sent.ref_sym && (rd_buf_sent.line == LineWidth'(l));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight_q[l] <= '0;
      end else if (started != sent) begin
        in_flight_q[l] <= started ? in_flight_q[l] + 1'b1 : in_flight_q[l] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q[l] <= '0;
      end else if (advance) begin
        read_ptr_q[l] <= read_ptr_q[l] + symbol_words(que_rd_head.log2n);
      end
    end
  end

  // Read engine
  // Reference reads are decided in their own cycle, because the table can take
  // the reference RAM in any cycle. Buffer reads come from data_issue_q.
  assign prefetch_room = (PrefetchFillWidth'(prefetch_fill) + PrefetchFillWidth'(issued_s1))
      < PrefetchFillWidth'(PrefetchDepth);
  assign ref_issue = engine_active_q && engine_ref_q && prefetch_room && ref_rd_grant;
  assign engine_issue = ref_issue || data_issue_q;
  assign engine_last = (engine_left_q == '0);

  always_comb begin
    engine_active_next = engine_active_q;
    engine_ref_next    = engine_ref_q;
    engine_line_next   = engine_line_q;
    engine_addr_next   = engine_addr_q;
    engine_left_next   = engine_left_q;
    if (head_start) begin
      engine_active_next = 1'b1;
      engine_ref_next    = que_rd_head.tag.ref_sym;
      engine_line_next   = que_rd_head.line;
      engine_addr_next   = que_rd_head.tag.ref_sym ? '0 : head_ptr;
      engine_left_next   = symbol_words(que_rd_head.log2n) - 1'b1;
    end else if (engine_issue) begin
      engine_active_next = !engine_last;
      engine_addr_next   = engine_addr_q + 1'b1;
      engine_left_next   = engine_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_active_q <= 1'b0;
      engine_ref_q    <= 1'b0;
      engine_line_q   <= '0;
      engine_addr_q   <= '0;
      engine_left_q   <= '0;
    end else begin
      engine_active_q <= engine_active_next;
      engine_ref_q    <= engine_ref_next;
      engine_line_q   <= engine_line_next;
      engine_addr_q   <= engine_addr_next;
      engine_left_q   <= engine_left_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_user_q <= '0;
    end else if (head_start) begin
      engine_user_q <= '{tag: que_rd_head.tag, log2n: que_rd_head.log2n};
    end
  end

  // Buffer read of the next cycle
  // It needs the prefetch room of the next cycle, so this cycle's issue and
  // pop are counted in, and it yields to the write that the write side
  // registers now.
  assign prefetch_fill_next = prefetch_fill + PrefetchFillWidth'(issued_s1)
      - PrefetchFillWidth'(out_load);
  assign prefetch_room_next = (prefetch_fill_next + PrefetchFillWidth'(engine_issue))
      < PrefetchFillWidth'(PrefetchDepth);
  assign data_issue_next = engine_active_next && !engine_ref_next && prefetch_room_next
      && !wr_ram_write_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_issue_q <= 1'b0;
    end else begin
      data_issue_q <= data_issue_next;
    end
  end

  assign rd_ram_read_next = data_issue_next;
  assign rd_ram_addr_next = BufAddrWidth'({engine_line_next, engine_addr_next});
  assign rd_ref_read = ref_issue;
  assign rd_ref_addr = RefAddrWidth'({engine_line_q, engine_addr_q[RefPtrWidth-1:0]});

  // Read data, one cycle after the issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_s1 <= 1'b0;
    end else begin
      issued_s1 <= engine_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_issue) begin
      issued_ref_s1  <= engine_ref_q;
      issued_last_s1 <= engine_last;
      issued_line_s1 <= engine_line_q;
      issued_user_s1 <= engine_user_q;
    end
  end

  // Reference samples sit in the upper 16 bits of the 24-bit sample
  assign ref_word_s1 = {
    ref_rd_data[RefWordWidth-1:RefSampleWidth],
    RefPadWidth'(0),
    ref_rd_data[RefSampleWidth-1:0],
    RefPadWidth'(0)
  };

  assign prefetch_in = '{
          data: issued_ref_s1 ? ref_word_s1 : ram_rd_data,
          last: issued_last_s1,
          line: issued_line_s1,
          user: issued_user_s1
      };

  gmb_fifo #(
      .WIDTH($bits(fft_beat_t)),
      .DEPTH(PrefetchDepth)
  ) u_prefetch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issued_s1),
      .in_ready (prefetch_in_ready),
      .in_data  (prefetch_in),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_ready),
      .out_data (prefetch_out),
      .fill     (prefetch_fill)
  );

  // AXI output register
  assign prefetch_ready = !m_fft_tvalid || m_fft_tready;
  assign out_load = prefetch_valid && prefetch_ready;
  assign out_handshake = m_fft_tvalid && m_fft_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_fft_tvalid <= 1'b0;
    end else if (prefetch_ready) begin
      m_fft_tvalid <= prefetch_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_fft_tdata <= '0;
      m_fft_tid   <= '0;
      out_user_q  <= '0;
      m_fft_tlast <= 1'b0;
    end else if (out_load) begin
      m_fft_tdata <= prefetch_out.data;
      m_fft_tid   <= prefetch_out.line;
      out_user_q  <= prefetch_out.user;
      m_fft_tlast <= prefetch_out.last;
    end
  end

  assign m_fft_tuser = out_user_q;

  // Releases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_sent <= '0;
    end else begin
      rd_buf_sent <= '{
          valid: out_handshake && m_fft_tlast,
          line: m_fft_tid,
          ref_sym: out_user_q.tag.ref_sym,
          log2n: out_user_q.log2n
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_skipped <= '0;
    end else begin
      rd_buf_skipped <= '{
          valid: head_skip,
          line: que_rd_head.line,
          ref_sym: que_rd_head.tag.ref_sym,
          log2n: que_rd_head.log2n
      };
    end
  end

  // Status fields other than the generation, and the FIFO's own ready, which
  // the credit check keeps high
  logic unused_status_fields;
  assign unused_status_fields = ^{tim_ctl_status, prefetch_in_ready};

endmodule
