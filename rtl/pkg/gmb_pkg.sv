// Gambrel-EQ shared types and build parameters

package gmb_pkg;

  // Build parameters
  typedef struct packed {
    int unsigned num_lines;
    int unsigned log2n_max;
    int unsigned samples_per_beat;
    int unsigned teq_mults;
    int unsigned cor_lanes;
    int unsigned desc_depth;
  } gmb_build_t;

  localparam gmb_build_t BuildCpe = '{
      num_lines: 1,
      log2n_max: 14,
      samples_per_beat: 2,
      teq_mults: 8,
      cor_lanes: 8,
      desc_depth: 8
  };

  localparam gmb_build_t BuildLineCard = '{
      num_lines: 4,
      log2n_max: 13,
      samples_per_beat: 1,
      teq_mults: 16,
      cor_lanes: 16,
      desc_depth: 8
  };

  // Widths common to both builds
  localparam int unsigned LinesMax = 4;
  localparam int unsigned LineWidth = 2;
  localparam int unsigned SamplesPerBeatMax = 2;
  localparam int unsigned Log2nWidth = 5;
  localparam int unsigned Log2nMin = 9;
  localparam int unsigned CeWidth = 11;
  localparam int unsigned CeMax = 1280;
  localparam int unsigned OffsetWidth = 15;
  localparam int unsigned PosWidth = 16;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned GenWidth = 4;
  localparam int unsigned EpochWidth = 4;

  localparam int unsigned AfeSampleWidth = 16;
  localparam int unsigned TeqOutWidth = 24;
  localparam int unsigned TeqCoefWidth = 18;
  localparam int unsigned TeqTapsMax = 32;
  localparam int unsigned TeqTapWidth = 5;
  localparam int unsigned TeqShiftWidth = 5;

  localparam int unsigned ToneWidth = 32;
  localparam int unsigned ToneIndexWidth = 13;
  localparam int unsigned FeqCoefWidth = 18;
  localparam int unsigned FeqExpWidth = 6;
  localparam int unsigned FeqGainWidth = 18;
  localparam int unsigned EqWidth = 20;
  localparam int unsigned EqFracBits = 10;
  localparam int unsigned ErrWidth = 16;
  localparam int unsigned BitsWidth = 4;
  localparam int unsigned SlopeWidth = 32;
  localparam int unsigned VcxoWidth = 16;

  // FEQ adaptation and training registers
  localparam int unsigned FeqStepWidth = 4;
  localparam int unsigned FeqEpowerLog2Width = 4;
  localparam int unsigned FeqTrainLog2Width = 3;
  localparam int unsigned FeqScaleMantWidth = 16;
  localparam int unsigned FeqScaleExpWidth = 6;
  localparam int unsigned FeqZeroCountWidth = 16;
  localparam int unsigned FeqTrainSymbolsWidth = 8;

  // Correlator jobs and memory
  localparam int unsigned CorTapsMin = 8;
  localparam int unsigned CorTapsMax = 32;
  localparam int unsigned CorWindowMax = 128;
  localparam int unsigned CorDelaysMax = 32;
  localparam int unsigned CorTapsWidth = 6;
  localparam int unsigned CorWindowWidth = 8;
  localparam int unsigned CorDelaysWidth = 6;
  localparam int unsigned CorDelay0Width = 10;
  localparam int unsigned CorPeriodsWidth = 4;
  localparam int unsigned CorShiftWidth = 4;
  localparam int unsigned CorWordWidth = 48;
  localparam int unsigned CorWordAddrWidth = 9;
  localparam int unsigned CorWords = 350;

  localparam int unsigned ApbAddrWidth = 21;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned TableAddrWidth = 16;
  localparam int unsigned TableDataWidth = 64;

  // Tag of one AFE sample, set by the framer's timing stage. Event bits hold
  // for every sample of the period in which the event takes effect.
  typedef struct packed {
    logic [LineWidth-1:0]  line;
    logic [Log2nWidth-1:0] log2n;
    logic [PosWidth-1:0]   pos;
    logic                  period_start;
    logic                  keep;
    logic                  first_kept;
    logic                  last_kept;
    logic                  bank;
    logic                  ev_slip;
    logic                  ev_stuff;
    logic                  ev_stuff_refused;
    logic                  ev_offset;
    logic                  ev_bank;
    logic                  ev_frame;
    logic [SeqWidth-1:0]   seq;
    logic [GenWidth-1:0]   gen;
    logic [EpochWidth-1:0] epoch;
  } gmb_sample_tag_t;

  // Symbol tag sent in TUSER and echoed by the FFT engine
  typedef struct packed {
    logic                ref_sym;
    logic [GenWidth-1:0] gen;
    logic [SeqWidth-1:0] seq;
  } gmb_sym_tag_t;

  localparam int unsigned SymTagWidth = $bits(gmb_sym_tag_t);

  // Descriptor of a symbol sent to the FFT engine
  typedef struct packed {
    logic [LineWidth-1:0]  line;
    logic [Log2nWidth-1:0] log2n;
    logic [EpochWidth-1:0] epoch;
    gmb_sym_tag_t          tag;
  } gmb_desc_t;

  // Timing record of one admitted data symbol
  typedef struct packed {
    logic [LineWidth-1:0]  line;
    logic [GenWidth-1:0]   gen;
    logic [SeqWidth-1:0]   seq;
    logic [SlopeWidth-1:0] slope;
  } gmb_timing_rec_t;

  // Input beat: up to two samples of one line, sample 0 first
  typedef struct packed {
    gmb_sample_tag_t [SamplesPerBeatMax-1:0]                  tag;
    logic [SamplesPerBeatMax-1:0][AfeSampleWidth-1:0] sample;
  } gmb_in_beat_t;

  // TEQ output beat, same tags, 24-bit samples
  typedef struct packed {
    gmb_sample_tag_t [SamplesPerBeatMax-1:0]               tag;
    logic [SamplesPerBeatMax-1:0][TeqOutWidth-1:0] sample;
  } gmb_teq_beat_t;

  // Per-line configuration from the register file
  typedef struct packed {
    logic                     enable;
    logic                     adapt;
    logic                     track;
    logic [Log2nWidth-1:0]    log2n;
    logic [CeWidth-1:0]       ce;
    logic [TeqShiftWidth-1:0] teq_shift;
    logic [SlopeWidth-1:0]    slope;
  } gmb_line_cfg_t;

  // Per-line command pulses from the register file
  typedef struct packed {
    logic                   soft_reset;
    logic                   slip;
    logic                   stuff;
    logic                   bank_switch;
    logic                   offset_load;
    logic [OffsetWidth-1:0] offset;
    logic                   ref_send;
    logic                   load_swap_arm;
    logic [SeqWidth-1:0]    load_swap_seq;
  } gmb_line_cmd_t;

  // Per-line framer status
  typedef struct packed {
    logic                  active_bank;
    logic                  bank_pending;
    logic                  slip_pending;
    logic                  stuff_pending;
    logic                  offset_pending;
    logic                  frame_pending;
    logic [Log2nWidth-1:0] log2n;
    logic [GenWidth-1:0]   gen;
    logic [EpochWidth-1:0] epoch;
    logic [SeqWidth-1:0]   seq;
  } gmb_frm_status_t;

  // Per-line framer event pulses
  typedef struct packed {
    logic sym_drop;
    logic sym_sent;
    logic stuff_refused;
    logic bank_switched;
    logic offset_applied;
    logic frame_applied;
    logic ref_sent;
  } gmb_frm_event_t;

  // FEQ event pulses (global: framing of the return stream)
  typedef struct packed {
    logic desc_skipped;
    logic sym_unmatched;
    logic sym_short;
    logic sym_long;
    logic rec_missing;
  } gmb_feq_event_t;

  // Per-line FEQ adaptation and training configuration
  typedef struct packed {
    logic [FeqStepWidth-1:0]       step;
    logic [FeqEpowerLog2Width-1:0] epower_log2;
    logic [FeqTrainLog2Width-1:0]  train_log2;
    logic [EpochWidth-1:0]         train_epoch;
    logic [FeqScaleMantWidth-1:0]  scale_mant;
    logic [FeqScaleExpWidth-1:0]   scale_exp;
  } gmb_feq_line_cfg_t;

  typedef struct packed {
    logic train_start;
    logic epower_start;
  } gmb_feq_line_cmd_t;

  typedef struct packed {
    logic                            train_busy;
    logic                            train_averaged;
    logic                            epower_busy;
    logic                            coef_busy;
    logic [FeqZeroCountWidth-1:0]    zero_count;
    logic [FeqTrainSymbolsWidth-1:0] train_symbols;
  } gmb_feq_line_status_t;

  typedef struct packed {
    logic train_done;
    logic epower_done;
  } gmb_feq_line_event_t;

  // Per-line correlation job configuration
  typedef struct packed {
    logic [CorTapsWidth-1:0]    taps;
    logic [CorWindowWidth-1:0]  window;
    logic [CorDelaysWidth-1:0]  delays;
    logic [CorDelay0Width-1:0]  delay0;
    logic [CorPeriodsWidth-1:0] periods_log2;
    logic [CorShiftWidth-1:0]   shift;
  } gmb_cor_cfg_t;

  // Table window access, held until acknowledged
  typedef struct packed {
    logic                      write;
    logic [LineWidth-1:0]      line;
    logic [TableAddrWidth-1:0] entry;
    logic [TableDataWidth-1:0] wdata;
  } gmb_tbl_req_t;

  typedef struct packed {
    logic [TableDataWidth-1:0] rdata;
    logic                      err;
  } gmb_tbl_rsp_t;

  localparam int unsigned TableAckCyclesMax = 16;

endpackage
