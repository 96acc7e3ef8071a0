// Pilot tracker widths and types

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

endpackage
