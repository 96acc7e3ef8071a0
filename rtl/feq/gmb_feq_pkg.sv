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

  // Adaptation and training
  localparam int unsigned GuardBits = 16;
  localparam int unsigned CoefExtWidth = FeqCoefWidth + GuardBits;
  localparam int unsigned TrainLog2Max = (1 << FeqTrainLog2Width) - 1;
  localparam int unsigned AccSumWidth = ToneWidth + TrainLog2Max;
  localparam int unsigned PowerWidth = 48;

  // One coefficient RAM word, mantissas with guard bits below the data path's 18
  typedef struct packed {
    logic [FeqExpWidth-1:0]  shift;
    logic [CoefExtWidth-1:0] im;
    logic [CoefExtWidth-1:0] re;
  } gmb_feq_coef_t;

  localparam int unsigned CoefEntryWidth = $bits(gmb_feq_coef_t);

  // One accumulator RAM word: training sums, or the error power in the low bits
  typedef struct packed {
    logic [AccSumWidth-1:0] im;
    logic [AccSumWidth-1:0] re;
  } gmb_feq_acc_t;

  localparam int unsigned AccEntryWidth = $bits(gmb_feq_acc_t);

  // What a symbol does besides equalizing, fixed at its start
  typedef struct packed {
    logic                    reference_symbol;
    logic                    writes;
    logic                    adapt;
    logic [FeqStepWidth-1:0] step;
    logic                    epower;
    logic                    epower_first;
    logic                    epower_last;
    logic                    train_sum;
    logic                    train_first;
    logic                    train_last;
    logic                    train_calc;
  } gmb_feq_flags_t;

  // Tone handed from the framing logic to the pipeline
  typedef struct packed {
    logic [LineWidth-1:0]      line;
    logic [ToneIndexWidth-1:0] index;
    logic                      last;
    logic                      error;
    gmb_feq_flags_t            flags;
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

  // Write-back of one tone, raised in the second cycle of its slot
  typedef struct packed {
    logic [LineWidth-1:0] line;
    logic                 last;
    gmb_feq_flags_t       flags;
    logic                 zeroed;
  } gmb_feq_done_t;

  // Number of significant bits of a non-negative value, 0 for 0
  localparam int unsigned BitLengthInWidth = 64;
  localparam int unsigned BitLengthWidth = 7;

  function automatic logic [BitLengthWidth-1:0] bit_length(
      input logic [BitLengthInWidth-1:0] value);
    logic [BitLengthWidth-1:0] length;
    length = '0;
    for (int position = 0; position < BitLengthInWidth; position++) begin
      if (value[position]) begin
        length = BitLengthWidth'(position + 1);
      end
    end
    return length;
  endfunction

  // Clamp to the range of a signed field of the given width
  localparam int unsigned FeqWideWidth = 64;

  function automatic logic signed [FeqWideWidth-1:0] feq_saturate(
      input logic signed [FeqWideWidth-1:0] value, input int unsigned width);
    logic signed [FeqWideWidth-1:0] high;
    logic signed [FeqWideWidth-1:0] low;
    high = (FeqWideWidth'(1) <<< (width - 1)) - 1;
    low  = -(FeqWideWidth'(1) <<< (width - 1));
    if (value > high) begin
      return high;
    end
    if (value < low) begin
      return low;
    end
    return value;
  endfunction

endpackage
