module gmb_vec_buffer
  import gmb_vec_pkg::*;
#(
    parameter int unsigned PART_WIDTH = VecUsPartWidth,
    parameter int unsigned USER_WIDTH = VecUsUserWidth,
    parameter bit          HAS_REF    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Input stream
    input  logic                    s_tvalid,
    output logic                    s_tready,
    input  logic [2*PART_WIDTH-1:0] s_tdata,
    input  logic [VecLineWidth-1:0] s_tid,
    input  logic [  USER_WIDTH-1:0] s_tuser,
    input  logic                    s_tlast,

    // Configuration and commands
    input  gmb_vec_cfg_t  ctl_buf_cfg,
    input  gmb_vec_live_t ctl_buf_live,
    input  logic          ctl_buf_flush,
    output logic          buf_ctl_flush_busy,
    output logic          buf_ctl_flush_done,

    // Head symbol to the matrix
    output logic         buf_mat_sym_valid,
    input  logic         mat_buf_sym_ready,
    output gmb_vec_sym_t buf_mat_sym,

    // Tone reads of the head's set, data VecBufferReadLatency cycles later
    input  logic                                      mat_buf_rd_valid,
    input  logic [VecToneWidth-1:0]                   mat_buf_rd_tone,
    input  logic                                      mat_buf_rd_last,
    output logic [    VecLines-1:0][2*PART_WIDTH-1:0] buf_mat_rd_data,

    output gmb_vec_buf_events_t buf_ctl_events
);

endmodule
