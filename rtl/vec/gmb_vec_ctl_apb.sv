// APB4 slave and block decode of the vectoring control
//
// We decode the block and capture the write data in the setup phase, so the
// access phase works from flops. Each block answers with ready, error and
// read data. Registers are ready in the first access cycle and windows when
// their store responds. Unaligned and unmapped addresses fail at once.

module gmb_vec_ctl_apb
  import gmb_vec_pkg::*;
  import gmb_vec_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [VecApbAddrWidth-1:0] paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [VecApbDataWidth-1:0] pwdata,
    input  logic [                3:0] pstrb,
    output logic [VecApbDataWidth-1:0] prdata,
    output logic                       pready,
    output logic                       pslverr,

    output gmb_vec_ctl_access_t apb_access,
    output logic                apb_global_valid,
    output logic                apb_us_valid,
    output logic                apb_ds_valid,
    output logic                apb_diag_valid,
    input  gmb_vec_ctl_rsp_t    global_apb_rsp,
    input  gmb_vec_ctl_rsp_t    us_apb_rsp,
    input  gmb_vec_ctl_rsp_t    ds_apb_rsp,
    input  gmb_vec_ctl_rsp_t    diag_apb_rsp
);

  gmb_vec_ctl_region_e                        decode_region;
  gmb_vec_ctl_region_e                        region_q;
  gmb_vec_ctl_access_t                        decode_access;
  gmb_vec_ctl_access_t                        access_q;
  logic                                       access_valid_q;
  logic                                       access_capture;
  logic                                       access_active;
  logic                                       access_done;
  gmb_vec_ctl_rsp_t                           selected_rsp;
  logic                [BlockSelectWidth-1:0] block_select;
  gmb_vec_ctl_offset_t                        block_offset;

  // Decode
  assign block_select = paddr[VecApbAddrWidth-1:BlockOffsetWidth];
  assign block_offset = paddr[BlockOffsetWidth-1:0];

  always_comb begin
    decode_region = REGION_NONE;
    if (paddr[1:0] == 2'b00) begin
      unique case (block_select)
        GlobalBlock: decode_region = REGION_GLOBAL;
        UsBlock: begin
          if (block_offset >= RegDiagAddr && block_offset <= RegDiagRExp) begin
            decode_region = REGION_DIAG;
          end else begin
            decode_region = REGION_US;
          end
        end
        DsBlock: decode_region = REGION_DS;
        default: decode_region = REGION_NONE;
      endcase
    end
  end

  assign decode_access.offset    = block_offset;
  assign decode_access.write     = pwrite;
  assign decode_access.strb_full = (pstrb == 4'b1111);
  assign decode_access.wdata     = pwdata;

  // Setup phase capture
  // A transfer whose setup phase fell in reset is captured in the first
  // cycle out of reset and completes one cycle later than usual.
  assign access_capture          = psel && !access_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
    end else if (access_capture) begin
      access_valid_q <= 1'b1;
    end else if (access_done) begin
      access_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
      region_q <= REGION_NONE;
    end else if (access_capture) begin
      access_q <= decode_access;
      region_q <= decode_region;
    end
  end

  // Block strobes
  assign access_active    = access_valid_q && psel && penable;
  assign apb_access       = access_q;
  assign apb_global_valid = access_active && (region_q == REGION_GLOBAL);
  assign apb_us_valid     = access_active && (region_q == REGION_US);
  assign apb_ds_valid     = access_active && (region_q == REGION_DS);
  assign apb_diag_valid   = access_active && (region_q == REGION_DIAG);

  // Response
  always_comb begin
    unique case (region_q)
      REGION_GLOBAL: selected_rsp = global_apb_rsp;
      REGION_US:     selected_rsp = us_apb_rsp;
      REGION_DS:     selected_rsp = ds_apb_rsp;
      REGION_DIAG:   selected_rsp = diag_apb_rsp;
      default: begin
        selected_rsp       = '0;
        selected_rsp.ready = 1'b1;
        selected_rsp.error = 1'b1;
      end
    endcase
  end

  assign access_done = access_active && selected_rsp.ready;
  assign pready      = access_done;
  assign pslverr     = access_done && selected_rsp.error;
  assign prdata      = (access_done && !access_q.write) ? selected_rsp.rdata : '0;

endmodule
