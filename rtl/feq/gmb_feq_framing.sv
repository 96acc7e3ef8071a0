// Framing of the FFT return stream
//
// At the first tone of each returned symbol we look up its line and tag in
// the descriptor FIFO, retire any skipped descriptors one per cycle, and pick
// the symbol's timing record. The symbol's tones are then handed to the
// pipeline in the first cycle of each tone slot, or discarded up to TLAST when
// the symbol is unmatched, stale, an unwanted reference symbol or cut at N/2.
// A reference symbol that training waits for goes to the training path
// instead. The loading swap state of every line lives here because it
// changes only at a symbol start.

module gmb_feq_framing
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter  int unsigned NUM_LINES  = 1,
    parameter  int unsigned LOG2N_MAX  = 14,
    parameter  int unsigned DESC_DEPTH = 8,
    localparam int unsigned AgeWidth   = $clog2(DESC_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // FFT return stream
    input  logic                   s_fft_tvalid,
    output logic                   s_fft_tready,
    input  logic [2*ToneWidth-1:0] s_fft_tdata,
    input  logic                   s_fft_tlast,

    // Tone slot and room downstream
    input logic tone_slot,
    input logic tbl_slot_claim,
    input logic out_room,

    // Descriptors
    input  logic                     desc_match_found,
    input  logic      [AgeWidth-1:0] desc_match_age,
    input  gmb_desc_t                desc_head,
    output logic                     desc_pop,

    // Timing records
    output logic         [LineWidth-1:0] rec_line,
    input  logic                         rec_head_valid,
    input  gmb_feq_rec_t                 rec_head,
    output logic                         rec_pop,

    input gmb_line_cmd_t   [NUM_LINES-1:0] ctl_line_cmd,
    input gmb_frm_status_t [NUM_LINES-1:0] tim_ctl_status,

    // Line state
    input  logic           [ NUM_LINES-1:0] line_writes_pending,
    input  logic           [ NUM_LINES-1:0] line_wants_reference,
    output logic                            sym_start,
    output logic           [ LineWidth-1:0] sym_line,
    output logic                            sym_reference,
    output logic           [EpochWidth-1:0] sym_epoch,
    input  gmb_feq_flags_t                  sym_flags,
    output logic                            sym_active,
    output logic                            active_coef_writes,

    // Tones to the pipeline, and reference tones to training
    output logic          tone_valid,
    output logic          reference_valid,
    output gmb_feq_tone_t tone,
    output logic          tone_bank,

    output gmb_feq_event_t                 feq_ctl_event,
    output logic           [NUM_LINES-1:0] feq_ctl_load_swapped,
    output logic           [NUM_LINES-1:0] feq_ctl_load_bank,
    output logic           [NUM_LINES-1:0] feq_ctl_load_armed
);

  typedef enum logic [2:0] {
    FRAME_HEAD,
    FRAME_RETIRE,
    FRAME_RECORD,
    FRAME_TONES,
    FRAME_DISCARD
  } frame_state_e;

  // Last tone index of a symbol of size 2^log2n, which has 2^(log2n-1) tones
  function automatic logic [ToneIndexWidth-1:0] last_tone(input logic [Log2nWidth-1:0] log2n);
    logic [Log2nWidth-1:0] size;
    size = log2n;
    if (size < Log2nWidth'(Log2nMin)) begin
      size = Log2nWidth'(Log2nMin);
    end else if (size > Log2nWidth'(LOG2N_MAX)) begin
      size = Log2nWidth'(LOG2N_MAX);
    end
    return (ToneIndexWidth'(1) << (size - 1'b1)) - 1'b1;
  endfunction

  // s is older than t when (t - s) mod 2^16 lies in 1 .. 2^15 - 1
  function automatic logic seq_older(input logic [SeqWidth-1:0] s, input logic [SeqWidth-1:0] t);
    logic [SeqWidth-1:0] distance;
    distance = t - s;
    return (distance != '0) && !distance[SeqWidth-1];
  endfunction

  // s is at or past the swap target t when (s - t) mod 2^16 is below 2^15
  function automatic logic seq_reached(input logic [SeqWidth-1:0] s, input logic [SeqWidth-1:0] t);
    logic [SeqWidth-1:0] distance;
    distance = s - t;
    return !distance[SeqWidth-1];
  endfunction

  function automatic logic [GenWidth-1:0] line_gen(input gmb_frm_status_t [NUM_LINES-1:0] status,
                                                   input logic [LineWidth-1:0] line);
    logic [GenWidth-1:0] gen;
    gen = '0;
    for (int index = 0; index < NUM_LINES; index++) begin
      if (line == LineWidth'(index)) begin
        gen = status[index].gen;
      end
    end
    return gen;
  endfunction

  frame_state_e                                      state_q;
  frame_state_e                                      state_next;
  logic                                              match_found_q;
  logic           [      AgeWidth-1:0]               skip_q;
  logic           [     LineWidth-1:0]               sym_line_q;
  logic           [      GenWidth-1:0]               sym_gen_q;
  logic           [      SeqWidth-1:0]               sym_seq_q;
  logic           [ToneIndexWidth-1:0]               last_index_q;
  logic                                              sym_bank_q;
  logic           [    SlopeWidth-1:0]               slope_q;
  logic           [    SlopeWidth-1:0]               phase_q;
  logic                                              sym_reference_q;
  logic           [    EpochWidth-1:0]               sym_epoch_q;
  gmb_feq_flags_t                                    sym_flags_q;
  logic           [ToneIndexWidth-1:0]               index_q;
  gmb_feq_event_t                                    event_next;
  gmb_feq_event_t                                    event_q;

  logic                                              head_stale;
  logic                                              head_unwanted;
  logic                                              sym_stale;
  logic                                              sym_wait;
  logic                                              sym_slope_zero;
  logic                                              at_last_tone;
  logic                                              accept;
  logic                                              swap_due;
  logic                                              sym_line_bank;
  logic           [     NUM_LINES-1:0]               sym_line_hit;

  logic           [     NUM_LINES-1:0]               load_bank_q;
  logic           [     NUM_LINES-1:0]               load_armed_q;
  logic           [     NUM_LINES-1:0]               load_swapped_q;
  logic           [     NUM_LINES-1:0][SeqWidth-1:0] load_target_q;

  assign head_stale = (desc_head.tag.gen != line_gen(tim_ctl_status, desc_head.line));

  always_comb begin
    head_unwanted = desc_head.tag.ref_sym;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (desc_head.line == LineWidth'(line) && line_wants_reference[line]) begin
        head_unwanted = 1'b0;
      end
    end
  end

  // A symbol waits while its line has writes in flight, because its tones
  // would read words that an earlier tone is about to change.
  always_comb begin
    sym_wait = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (sym_line_hit[line]) begin
        sym_wait = line_writes_pending[line];
      end
    end
  end
  assign sym_stale = (sym_gen_q != line_gen(tim_ctl_status, sym_line_q));
  assign at_last_tone = (index_q == last_index_q);

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_hit
    assign sym_line_hit[line] = (sym_line_q == LineWidth'(line));
  end

  // Loading swap due for the symbol being started
  always_comb begin
    swap_due      = 1'b0;
    sym_line_bank = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (sym_line_hit[line]) begin
        sym_line_bank = load_bank_q[line];
        swap_due = load_armed_q[line] && !ctl_line_cmd[line].soft_reset && !sym_reference_q &&
            seq_reached(sym_seq_q, load_target_q[line]);
      end
    end
  end

  // Stream handshake
  always_comb begin
    unique case (state_q)
      FRAME_TONES:   s_fft_tready = tone_slot && !tbl_slot_claim && out_room;
      FRAME_DISCARD: s_fft_tready = tone_slot;
      default:       s_fft_tready = 1'b0;
    endcase
  end

  assign accept = s_fft_tvalid && s_fft_tready;

  // Framing decisions
  always_comb begin
    state_next      = state_q;
    event_next      = '0;
    desc_pop        = 1'b0;
    rec_pop         = 1'b0;
    sym_start       = 1'b0;
    sym_slope_zero  = 1'b0;
    tone_valid      = 1'b0;
    reference_valid = 1'b0;

    unique case (state_q)
      FRAME_HEAD: begin
        if (s_fft_tvalid) begin
          state_next = FRAME_RETIRE;
        end
      end

      FRAME_RETIRE: begin
        if (!match_found_q) begin
          event_next.sym_unmatched = 1'b1;
          state_next               = FRAME_DISCARD;
        end else if (skip_q != '0) begin
          desc_pop                = 1'b1;
          event_next.desc_skipped = 1'b1;
        end else begin
          desc_pop   = 1'b1;
          state_next = (head_stale || head_unwanted) ? FRAME_DISCARD : FRAME_RECORD;
        end
      end

      FRAME_RECORD: begin
        if (sym_stale) begin
          state_next = FRAME_DISCARD;
        end else if (sym_wait) begin
          state_next = FRAME_RECORD;
        end else if (sym_reference_q) begin
          sym_start  = 1'b1;
          state_next = FRAME_TONES;
        end else if (rec_head_valid) begin
          if (rec_head.gen != sym_gen_q || seq_older(rec_head.seq, sym_seq_q)) begin
            rec_pop = 1'b1;
          end else if (rec_head.seq == sym_seq_q) begin
            rec_pop    = 1'b1;
            sym_start  = 1'b1;
            state_next = FRAME_TONES;
          end else begin
            // The record is newer, so ours was never written. It stays for
            // its own symbol.
            sym_start              = 1'b1;
            sym_slope_zero         = 1'b1;
            event_next.rec_missing = 1'b1;
            state_next             = FRAME_TONES;
          end
        end
      end

      FRAME_TONES: begin
        if (accept) begin
          tone_valid      = !sym_reference_q;
          reference_valid = sym_reference_q;
          if (s_fft_tlast) begin
            event_next.sym_short = !at_last_tone;
            state_next           = FRAME_HEAD;
          end else if (at_last_tone) begin
            event_next.sym_long = 1'b1;
            state_next          = FRAME_DISCARD;
          end
        end
      end

      default: begin
        if (accept && s_fft_tlast) begin
          state_next = FRAME_HEAD;
        end
      end
    endcase
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FRAME_HEAD;
      event_q <= '0;
    end else begin
      state_q <= state_next;
      event_q <= event_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_found_q <= 1'b0;
      skip_q        <= '0;
    end else if (state_q == FRAME_HEAD && s_fft_tvalid) begin
      match_found_q <= desc_match_found;
      skip_q        <= desc_match_age;
    end else if (state_q == FRAME_RETIRE && skip_q != '0) begin
      skip_q <= skip_q - 1'b1;
    end
  end

  // Symbol context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_line_q      <= '0;
      sym_gen_q       <= '0;
      sym_seq_q       <= '0;
      sym_reference_q <= 1'b0;
      sym_epoch_q     <= '0;
      last_index_q    <= '0;
    end else if (state_q == FRAME_RETIRE && match_found_q && skip_q == '0) begin
      sym_line_q      <= desc_head.line;
      sym_gen_q       <= desc_head.tag.gen;
      sym_seq_q       <= desc_head.tag.seq;
      sym_reference_q <= desc_head.tag.ref_sym;
      sym_epoch_q     <= desc_head.epoch;
      last_index_q    <= last_tone(desc_head.log2n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_q     <= '0;
      sym_bank_q  <= 1'b0;
      sym_flags_q <= '0;
    end else if (sym_start) begin
      slope_q     <= (sym_slope_zero || sym_reference_q) ? '0 : rec_head.slope;
      sym_bank_q  <= sym_line_bank ^ swap_due;
      sym_flags_q <= sym_flags;
    end
  end

  // Tone index and rotor phase, k x slope kept by accumulation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      phase_q <= '0;
    end else if (sym_start) begin
      index_q <= '0;
      phase_q <= '0;
    end else if (tone_valid || reference_valid) begin
      index_q <= index_q + 1'b1;
      phase_q <= phase_q + slope_q;
    end
  end

  // Loading banks
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_load
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_bank_q[line]    <= 1'b0;
        load_armed_q[line]   <= 1'b0;
        load_target_q[line]  <= '0;
        load_swapped_q[line] <= 1'b0;
      end else begin
        load_swapped_q[line] <= sym_start && sym_line_hit[line] && swap_due;
        if (ctl_line_cmd[line].soft_reset) begin
          load_armed_q[line] <= 1'b0;
        end else if (ctl_line_cmd[line].load_swap_arm) begin
          load_armed_q[line]  <= 1'b1;
          load_target_q[line] <= ctl_line_cmd[line].load_swap_seq;
        end else if (sym_start && sym_line_hit[line] && swap_due) begin
          load_armed_q[line] <= 1'b0;
          load_bank_q[line]  <= !load_bank_q[line];
        end
      end
    end
  end

  // Outputs
  assign rec_line = sym_line_q;

  always_comb begin
    tone.line  = sym_line_q;
    tone.index = index_q;
    tone.last  = s_fft_tlast || at_last_tone;
    tone.error = s_fft_tlast && !at_last_tone;
    tone.flags = sym_flags_q;
    tone.phase = phase_q;
    tone.y_im  = s_fft_tdata[ToneWidth+:ToneWidth];
    tone.y_re  = s_fft_tdata[ToneWidth-1:0];
  end

  assign sym_line             = sym_line_q;
  assign sym_reference        = sym_reference_q;
  assign sym_epoch            = sym_epoch_q;
  assign sym_active           = (state_q == FRAME_TONES);
  assign active_coef_writes   = sym_flags_q.adapt || sym_flags_q.train_calc;

  assign tone_bank            = sym_bank_q;
  assign feq_ctl_event        = event_q;
  assign feq_ctl_load_swapped = load_swapped_q;
  assign feq_ctl_load_bank    = load_bank_q;
  assign feq_ctl_load_armed   = load_armed_q;

endmodule
