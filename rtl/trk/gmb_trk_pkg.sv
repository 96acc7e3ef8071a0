// Pilot tracker widths, types and constant tables

package gmb_trk_pkg;

  import gmb_pkg::*;

  localparam int unsigned PilotsMax = 2;
  localparam int unsigned PilotIndexWidth = 13;
  localparam int unsigned StateWidth = 50;
  localparam int unsigned CoefWidth = 38;
  localparam int unsigned CoefFracBits = 36;
  localparam int unsigned BinWidth = 40;
  localparam int unsigned RecipWidth = 41;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned TimingWidth = 32;
  localparam int unsigned FreqWidth = 32;
  localparam int unsigned ErrorWidth = 29;

  // Loop registers
  localparam int unsigned GainWidth = 24;
  localparam int unsigned GearLenWidth = 8;
  localparam int unsigned CaptureLog2Width = 3;
  localparam int unsigned CaptureLog2Max = 5;
  localparam int unsigned MixWidth = 9;
  localparam int unsigned MixOne = 256;
  localparam int unsigned LockCountWidth = 8;
  localparam int unsigned ThreshWidth = 27;
  localparam int unsigned SymbolsWidth = 16;
  localparam int unsigned DropsWidth = 16;
  localparam int unsigned CaptureSumWidth = PhaseWidth + CaptureLog2Max;

  // Timing and integrator limits, in 2^-20 sample and 2^-16 VCXO LSB
  localparam int unsigned SampleShift = 20;
  localparam int unsigned TimingLimitLog2 = 27;
  localparam int unsigned PiClampLog2 = 19;
  localparam int unsigned WordShift = 16;
  localparam int unsigned AcqShift = 11;
  localparam int unsigned IntShift = 16;
  localparam int unsigned PropShift = 28;
  localparam int unsigned MixShift = 8;
  localparam int unsigned ErrorShiftBase = 52;
  localparam int unsigned PhaseShiftBase = 12;

  // Coefficient CORDIC: x, y with 44 fraction bits, z in 2^-48 turn
  localparam int unsigned RotSteps = 40;
  localparam int unsigned RotWidth = 46;
  localparam int unsigned AngleWidth = 49;
  localparam int unsigned AngleUnitShift = 34;
  localparam int unsigned RotOutShift = 8;
  localparam int unsigned QuarterTurn = 4096;
  localparam int unsigned HalfTurn = 8192;
  localparam logic [RotWidth-1:0] RotGain = RotWidth'(44'h9B74EDA8436);

  // Phase CORDIC: eight guard bits on the bins, |x| and |y| below 2^46.
  localparam int unsigned VecSteps = 32;
  localparam int unsigned VecWidth = 48;
  localparam int unsigned VecGuardBits = 8;

  // Register window, one word each
  localparam int unsigned RegWordWidth = 6;
  localparam int unsigned RegPilot0 = 0;
  localparam int unsigned RegPilot1 = 1;
  localparam int unsigned RegGear = 2;
  localparam int unsigned RegMix = 3;
  localparam int unsigned RegKa = 4;
  localparam int unsigned RegKpWide = 5;
  localparam int unsigned RegKiWide = 6;
  localparam int unsigned RegKpNarrow = 7;
  localparam int unsigned RegKiNarrow = 8;
  localparam int unsigned RegLock = 9;
  localparam int unsigned RegLockThresh = 10;
  localparam int unsigned RegLossThresh = 11;
  localparam int unsigned RegVcxoStart = 12;
  localparam int unsigned RegCapture = 13;
  localparam int unsigned RegStatus = 16;
  localparam int unsigned RegTiming = 17;
  localparam int unsigned RegFreq = 18;
  localparam int unsigned RegWord = 19;
  localparam int unsigned RegSlope = 20;
  localparam int unsigned RegPhase0 = 21;
  localparam int unsigned RegError0 = 23;
  localparam int unsigned RegSymbols = 25;
  localparam int unsigned RegDrops = 27;
  localparam int unsigned RegCos0 = 32;
  localparam int unsigned RegRecip0 = 40;
  localparam int unsigned RegBin0 = 44;
  localparam int unsigned RegBinLast = 51;

  // Reset values of the loop registers (N = 16,384, CE = 1,280)
  localparam logic [GearLenWidth-1:0] AcqLenReset = 8'd16;
  localparam logic [GearLenWidth-1:0] WideLenReset = 8'd32;
  localparam logic [CaptureLog2Width-1:0] CaptureLog2Reset = 3'd5;
  localparam logic [MixWidth-1:0] MixReset = 9'd51;
  localparam logic [GainWidth-1:0] KaReset = 24'd181159;
  localparam logic [GainWidth-1:0] KpWideReset = 24'd362319;
  localparam logic [GainWidth-1:0] KiWideReset = 24'd362319;
  localparam logic [GainWidth-1:0] KpNarrowReset = 24'd181159;
  localparam logic [GainWidth-1:0] KiNarrowReset = 24'd90580;
  localparam logic [LockCountWidth-1:0] LockCountReset = 8'd8;
  localparam logic [LockCountWidth-1:0] LossCountReset = 8'd4;
  localparam logic [ThreshWidth-1:0] LockThreshReset = ThreshWidth'(1 << 16);
  localparam logic [ThreshWidth-1:0] LossThreshReset = ThreshWidth'(1 << 19);

  // Recursion step and bin formation share the pipeline
  typedef enum logic [1:0] {
    GzOpStep,
    GzOpBinReal,
    GzOpBinImag
  } gz_op_e;

  // One kept sample in the Goertzel queue
  typedef struct packed {
    logic                   kept;
    logic                   first;
    logic                   last;
    logic [TeqOutWidth-1:0] value;
  } gz_sample_t;

  typedef struct packed {
    logic [LineWidth-1:0]                       line;
    gz_sample_t [SamplesPerBeatMax-1:0] sample;
  } gz_entry_t;

  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic signed [StateWidth-1:0] state_t;
  typedef logic signed [BinWidth-1:0] bin_t;
  typedef logic [RecipWidth-1:0] recip_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [TimingWidth-1:0] timing_t;

  // Loop gears as seen in STATUS
  typedef enum logic [2:0] {
    GearIdle,
    GearWait,
    GearAcquire,
    GearCapture,
    GearWide,
    GearNarrow
  } trk_gear_e;

  typedef struct packed {
    logic                       enable;
    logic [PilotIndexWidth-1:0] index;
  } trk_pilot_cfg_t;

  // Gear lengths, gains and lock rules of one line
  typedef struct packed {
    logic [GearLenWidth-1:0]     acq_len;
    logic [GearLenWidth-1:0]     wide_len;
    logic [CaptureLog2Width-1:0] capture_log2;
    logic [MixWidth-1:0]         mix;
    logic [GainWidth-1:0]        ka;
    logic [GainWidth-1:0]        kp_wide;
    logic [GainWidth-1:0]        ki_wide;
    logic [GainWidth-1:0]        kp_narrow;
    logic [GainWidth-1:0]        ki_narrow;
    logic [LockCountWidth-1:0]   lock_count;
    logic [LockCountWidth-1:0]   loss_count;
    logic [ThreshWidth-1:0]      lock_thresh;
    logic [ThreshWidth-1:0]      loss_thresh;
  } trk_loop_gain_t;

  // Loop registers of one line
  typedef struct packed {
    trk_pilot_cfg_t [PilotsMax-1:0] pilot;
    logic [VcxoWidth-1:0]           vcxo_start;
    trk_loop_gain_t                 gain;
  } trk_line_cfg_t;

  // Coefficients of one pilot
  typedef struct packed {
    logic   valid;
    coef_t  cos;
    coef_t  sin;
    recip_t recip;
  } trk_coef_t;

  // Loop state of one line as the register window shows it
  typedef struct packed {
    trk_gear_e                            gear;
    logic                                 locked;
    logic                                 slip_pending;
    logic                                 stuff_pending;
    timing_t                              timing;
    logic signed [FreqWidth-1:0]          freq;
    logic signed [VcxoWidth-1:0]          word;
    logic signed [SlopeWidth-1:0]         slope;
    phase_t [PilotsMax-1:0]               phase;
    logic [PilotsMax-1:0][ErrorWidth-1:0] error;
    logic [SymbolsWidth-1:0]              symbols;
    bin_t [PilotsMax-1:0]                 bin_re;
    bin_t [PilotsMax-1:0]                 bin_im;
  } trk_line_stat_t;

  // End of one symbol as the tags showed it, a restart from the tags, or both.
  // A record without a symbol carries no bins.
  typedef struct packed {
    logic [LineWidth-1:0]  line;
    logic                  ended;
    logic                  restart;
    logic                  measured;
    logic [PilotsMax-1:0]  take;
    logic signed [1:0]     move;
    logic                  recapture;
    logic [SeqWidth-1:0]   seq;
    logic [Log2nWidth-1:0] log2n;
    logic                  slip_pending;
    logic                  stuff_pending;
  } trk_sym_end_t;

  // Both bins of both pilots of one symbol
  typedef struct packed {
    bin_t [PilotsMax-1:0] re;
    bin_t [PilotsMax-1:0] im;
  } trk_bins_t;

  // Loop state of one line, and the working copy that an update steps through
  typedef struct packed {
    trk_gear_e                                 gear;
    timing_t                                   timing;
    logic signed [FreqWidth-1:0]               freq;
    logic signed [VcxoWidth-1:0]               word;
    phase_t [PilotsMax-1:0]                    ref_phase;
    logic [PilotsMax-1:0]                      ref_valid;
    logic [PilotsMax-1:0][CaptureSumWidth-1:0] capture_sum;
    logic [GearLenWidth-1:0]                   count;
    logic [LockCountWidth-1:0]                 lock_run;
    logic                                      locked;
    logic                                      averaged;
    logic [SymbolsWidth-1:0]                   symbols;
    logic [Log2nWidth-1:0]                     log2n;
    logic [SeqWidth-1:0]                       timing_seq;
    phase_t [PilotsMax-1:0]                    phase;
    logic [PilotsMax-1:0][ErrorWidth-1:0]      error;
    trk_bins_t                                 sym_bins;
  } trk_loop_state_t;

  // Fields of the loop state that the gear step writes
  typedef struct packed {
    trk_gear_e                                 gear;
    timing_t                                   timing;
    logic [PilotsMax-1:0][CaptureSumWidth-1:0] capture_sum;
    logic [GearLenWidth-1:0]                   count;
    logic [LockCountWidth-1:0]                 lock_run;
    logic                                      locked;
    logic                                      averaged;
    logic [SymbolsWidth-1:0]                   symbols;
    logic [Log2nWidth-1:0]                     log2n;
  } trk_gear_state_t;

  // Steps of one update
  typedef enum logic [4:0] {
    SqIdle,
    SqPhase,
    SqPhaseWait,
    SqPredict,
    SqPhaseOfTiming,
    SqPhaseOfTimingWait,
    SqReference,
    SqResidual,
    SqError,
    SqErrorWait,
    SqMix,
    SqMixWait,
    SqTiming,
    SqClip,
    SqIntegrate,
    SqIntegrateWait,
    SqProportional,
    SqProportionalWait,
    SqWord,
    SqGear,
    SqLock,
    SqAverage,
    SqAverageShift,
    SqAverageApply,
    SqAverageWrite,
    SqRequest,
    SqWrite
  } trk_step_e;

  // atan(2^-i) in 2^-48 turn
  function automatic logic [AngleWidth-1:0] rot_angle(input logic [5:0] step);
    case (step)
      0: return AngleWidth'(46'h200000000000);
      1: return AngleWidth'(46'h12E4051D9DF3);
      2: return AngleWidth'(46'h09FB385B5EE4);
      3: return AngleWidth'(46'h051111D41DDE);
      4: return AngleWidth'(46'h028B0D430E59);
      5: return AngleWidth'(46'h0145D7E15904);
      6: return AngleWidth'(46'h00A2F61E5C28);
      7: return AngleWidth'(46'h00517C5511D4);
      8: return AngleWidth'(46'h0028BE5346D1);
      9: return AngleWidth'(46'h00145F2EBB31);
      10: return AngleWidth'(46'h000A2F980092);
      11: return AngleWidth'(46'h000517CC14A8);
      12: return AngleWidth'(46'h00028BE60CE0);
      13: return AngleWidth'(46'h000145F306C1);
      14: return AngleWidth'(46'h0000A2F9836B);
      15: return AngleWidth'(46'h0000517CC1B7);
      16: return AngleWidth'(46'h000028BE60DC);
      17: return AngleWidth'(46'h0000145F306E);
      18: return AngleWidth'(46'h00000A2F9837);
      19: return AngleWidth'(46'h00000517CC1B);
      20: return AngleWidth'(46'h0000028BE60E);
      21: return AngleWidth'(46'h00000145F307);
      22: return AngleWidth'(46'h000000A2F983);
      23: return AngleWidth'(46'h000000517CC2);
      24: return AngleWidth'(46'h00000028BE61);
      25: return AngleWidth'(46'h000000145F30);
      26: return AngleWidth'(46'h0000000A2F98);
      27: return AngleWidth'(46'h0000000517CC);
      28: return AngleWidth'(46'h000000028BE6);
      29: return AngleWidth'(46'h0000000145F3);
      30: return AngleWidth'(46'h00000000A2FA);
      31: return AngleWidth'(46'h00000000517D);
      32: return AngleWidth'(46'h0000000028BE);
      33: return AngleWidth'(46'h00000000145F);
      34: return AngleWidth'(46'h000000000A30);
      35: return AngleWidth'(46'h000000000518);
      36: return AngleWidth'(46'h00000000028C);
      37: return AngleWidth'(46'h000000000146);
      38: return AngleWidth'(46'h0000000000A3);
      39: return AngleWidth'(46'h000000000051);
      default: return '0;
    endcase
  endfunction

  // The same angles rounded to 2^-32 turn
  function automatic logic [PhaseWidth-1:0] vec_angle(input logic [4:0] step);
    case (step)
      0: return PhaseWidth'(32'h20000000);
      1: return PhaseWidth'(32'h12E4051E);
      2: return PhaseWidth'(32'h09FB385B);
      3: return PhaseWidth'(32'h051111D4);
      4: return PhaseWidth'(32'h028B0D43);
      5: return PhaseWidth'(32'h0145D7E1);
      6: return PhaseWidth'(32'h00A2F61E);
      7: return PhaseWidth'(32'h00517C55);
      8: return PhaseWidth'(32'h0028BE53);
      9: return PhaseWidth'(32'h00145F2F);
      10: return PhaseWidth'(32'h000A2F98);
      11: return PhaseWidth'(32'h000517CC);
      12: return PhaseWidth'(32'h00028BE6);
      13: return PhaseWidth'(32'h000145F3);
      14: return PhaseWidth'(32'h0000A2FA);
      15: return PhaseWidth'(32'h0000517D);
      16: return PhaseWidth'(32'h000028BE);
      17: return PhaseWidth'(32'h0000145F);
      18: return PhaseWidth'(32'h00000A30);
      19: return PhaseWidth'(32'h00000518);
      20: return PhaseWidth'(32'h0000028C);
      21: return PhaseWidth'(32'h00000146);
      22: return PhaseWidth'(32'h000000A3);
      23: return PhaseWidth'(32'h00000051);
      24: return PhaseWidth'(32'h00000029);
      25: return PhaseWidth'(32'h00000014);
      26: return PhaseWidth'(32'h0000000A);
      27: return PhaseWidth'(32'h00000005);
      28: return PhaseWidth'(32'h00000003);
      29: return PhaseWidth'(32'h00000001);
      30: return PhaseWidth'(32'h00000001);
      31: return PhaseWidth'(32'h00000000);
      default: return '0;
    endcase
  endfunction

endpackage
