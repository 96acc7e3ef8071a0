// Framer buffer types shared by its submodules

package gmb_frm_buffer_pkg;

  import gmb_pkg::*;

  // Committed symbols a line may have waiting to be sent
  localparam int unsigned CommittedMax = 4;
  localparam int unsigned CommittedWidth = $clog2(CommittedMax + 1);

  // Reference RAM words hold two 16-bit samples
  localparam int unsigned RefSampleWidth = 16;
  localparam int unsigned RefWordWidth = 2 * RefSampleWidth;
  localparam int unsigned RefPadWidth = TeqOutWidth - RefSampleWidth;

  localparam int unsigned BufWordWidth = 2 * TeqOutWidth;

  // TUSER of the FFT out stream
  typedef struct packed {
    gmb_sym_tag_t          tag;
    logic [Log2nWidth-1:0] log2n;
  } gmb_fft_user_t;

  // A symbol leaving the buffer, sent or skipped
  typedef struct packed {
    logic                  valid;
    logic [LineWidth-1:0]  line;
    logic                  ref_sym;
    logic [Log2nWidth-1:0] log2n;
  } gmb_buf_release_t;

endpackage
