// FEQ types and widths shared by the unit's modules

package gmb_feq_pkg;

  import gmb_pkg::*;

  // Tables
  localparam int unsigned GainEntries = 16;
  localparam int unsigned GainSelWidth = $clog2(GainEntries);
  localparam int unsigned GainUnity = 65536;
  localparam int unsigned LoadWordWidth = 32;
  localparam int unsigned TonesPerLoadWord = LoadWordWidth / BitsWidth;
  localparam int unsigned NibbleSelWidth = $clog2(TonesPerLoadWord);
  localparam int unsigned LoadBanks = 2;

  // Rotor
  localparam int unsigned PhaseWidth = 12;
  localparam int unsigned PhaseFracWidth = SlopeWidth - PhaseWidth;
  localparam int unsigned QuadrantWidth = 2;
  localparam int unsigned RotorRomIndexWidth = PhaseWidth - QuadrantWidth + 1;
  localparam int unsigned RotorRomWidth = 17;
  localparam int unsigned RotorWidth = RotorRomWidth + 1;

  // Arithmetic
  localparam int unsigned UnitShift = 16;
  localparam int unsigned StageWidth = 24;
  localparam int unsigned CoefProductWidth = ToneWidth + FeqCoefWidth;
  localparam int unsigned GainProductWidth = StageWidth + FeqGainWidth;
  localparam int unsigned RotorProductWidth = StageWidth + RotorWidth;
  localparam int unsigned DecisionWidth = 9;

  // One coefficient RAM word
  typedef struct packed {
    logic [FeqExpWidth-1:0]  shift;
    logic [FeqCoefWidth-1:0] im;
    logic [FeqCoefWidth-1:0] re;
  } gmb_feq_coef_t;

  localparam int unsigned CoefEntryWidth = $bits(gmb_feq_coef_t);

  // Tone handed from the framing logic to the pipeline
  typedef struct packed {
    logic [LineWidth-1:0]      line;
    logic [ToneIndexWidth-1:0] index;
    logic                      last;
    logic                      error;
    logic [SlopeWidth-1:0]     phase;
    logic [ToneWidth-1:0]      y_im;
    logic [ToneWidth-1:0]      y_re;
  } gmb_feq_tone_t;

  // Demapper beat, fields in port order
  typedef struct packed {
    logic                      last;
    logic [LineWidth-1:0]      line;
    logic [ToneIndexWidth-1:0] index;
    logic                      error;
    logic [BitsWidth-1:0]      bits;
    logic [ErrWidth-1:0]       e_im;
    logic [ErrWidth-1:0]       e_re;
    logic [EqWidth-1:0]        z_im;
    logic [EqWidth-1:0]        z_re;
  } gmb_feq_beat_t;

  localparam int unsigned BeatWidth = $bits(gmb_feq_beat_t);

  // Timing record as kept per line
  typedef struct packed {
    logic [GenWidth-1:0]   gen;
    logic [SeqWidth-1:0]   seq;
    logic [SlopeWidth-1:0] slope;
  } gmb_feq_rec_t;

  localparam int unsigned RecWidth = $bits(gmb_feq_rec_t);

endpackage
