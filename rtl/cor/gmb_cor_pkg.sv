// Correlator types and limits

package gmb_cor_pkg;

  import gmb_pkg::*;

  // Correlation memory layout of one line
  localparam int unsigned CorRyyBase = 0;
  localparam int unsigned CorRxxBase = 32;
  localparam int unsigned CorCrossBase = 160;

  // One pass covers 40 lags, in groups of 8 for each lane group
  localparam int unsigned CorLags = 40;
  localparam int unsigned CorLagWidth = 6;
  localparam int unsigned CorLanesPerGroup = 8;
  localparam int unsigned CorItemsPerSample = CorLags / CorLanesPerGroup;
  localparam int unsigned CorItemWidth = 3;

  // History of feed values, enough for the largest rxx lag
  localparam int unsigned CorHistory = CorWindowMax - 1;

  localparam int unsigned CorProductWidth = 2 * AfeSampleWidth;
  localparam int unsigned CorPassWidth = 3;
  localparam int unsigned CorJobIdWidth = 2;
  localparam int unsigned CorQueueDepth = 8;
  localparam int unsigned CorQueueFillWidth = $clog2(CorQueueDepth + 1);
  localparam int unsigned CorLanePipeDepth = 4;

  typedef enum logic [1:0] {
    COR_KIND_RYY,
    COR_KIND_CROSS,
    COR_KIND_RXX
  } cor_kind_e;

  typedef enum logic [1:0] {
    COR_IDLE,
    COR_SETUP,
    COR_RUN,
    COR_FINISH
  } cor_phase_e;

  // Which words a finished pass adds into, and whether it ends the job
  typedef struct packed {
    cor_kind_e               kind;
    logic [CorPassWidth-1:0] group;
    logic [CorLagWidth-1:0]  lag_low;
    logic [CorLagWidth-1:0]  lag_high;
    logic                    last;
  } cor_pass_t;

  // One sample of a training line, as the sequencer sends it
  typedef struct packed {
    logic [LineWidth-1:0]     line;
    logic [CorJobIdWidth-1:0] job;
    logic                     run;
    logic                     first;
    logic                     feed_ref;
    logic                     current_ref;
    logic [CorPassWidth-1:0]  base_group;
    logic [CorLagWidth-1:0]   lag_low;
    logic [CorLagWidth-1:0]   lag_high;
    logic [CorShiftWidth-1:0] shift;
    logic                     dump;
    cor_pass_t                dump_pass;
  } cor_record_t;

  // Queue entry: the record with its feed and current operand resolved
  typedef struct packed {
    cor_record_t               record;
    logic [AfeSampleWidth-1:0] feed;
    logic [AfeSampleWidth-1:0] current;
  } cor_entry_t;

  // Pass end marker, travels behind the last products of the pass
  typedef struct packed {
    logic [LineWidth-1:0]     line;
    logic [CorJobIdWidth-1:0] job;
    cor_pass_t                pass;
  } cor_marker_t;

  // Work of one lane group in one cycle
  typedef struct packed {
    logic [LineWidth-1:0]                            line;
    logic [CorJobIdWidth-1:0]                        job;
    logic [CorItemWidth-1:0]                         item;
    logic                                            first;
    logic [CorShiftWidth-1:0]                        shift;
    logic [CorLanesPerGroup-1:0]                     enable;
    logic [AfeSampleWidth-1:0]                       current;
    logic [CorLanesPerGroup-1:0][AfeSampleWidth-1:0] window;
  } cor_item_t;

endpackage
