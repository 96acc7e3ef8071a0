// FEQ coefficient, accumulator, loading and gain tables with their windows
//
// The data path reads the coefficient, accumulator and loading RAMs in the
// first cycle of each two-cycle tone slot, and writes back coefficients and
// accumulators in the second. A table access takes a first cycle by claiming
// it, which keeps the framing logic from starting a tone there, so the access
// costs the tone stream one bubble. Gains are flops and need no slot.

module gmb_feq_tables
  import gmb_pkg::*;
  import gmb_feq_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1,
    parameter int unsigned LOG2N_MAX = 14
) (
    input logic clk,
    input logic rst_n,

    // Data path reads
    input  logic                               tone_slot,
    output logic                               tbl_slot_claim,
    input  logic                               tone_read,
    input  logic          [     LineWidth-1:0] tone_line,
    input  logic          [ToneIndexWidth-1:0] tone_index,
    input  logic                               tone_bank,
    output gmb_feq_coef_t                      tbl_coef,
    output gmb_feq_acc_t                       tbl_acc,
    output logic          [ LoadWordWidth-1:0] tbl_load_word,

    // Write-back, second cycle of a slot
    input logic                               write_coef,
    input logic                               write_acc,
    input logic          [     LineWidth-1:0] write_line,
    input logic          [ToneIndexWidth-1:0] write_index,
    input gmb_feq_coef_t                      write_coef_data,
    input gmb_feq_acc_t                       write_acc_data,
    input logic          [     NUM_LINES-1:0] line_acc_sums,

    input  logic [   LineWidth-1:0] gain_line,
    input  logic [   BitsWidth-1:0] gain_bits,
    output logic [FeqGainWidth-1:0] gain_value,

    // Table windows
    input  gmb_tbl_req_t ctl_tbl_req,
    input  logic         ctl_fcoef_tbl_valid,
    output logic         fcoef_ctl_tbl_ack,
    output gmb_tbl_rsp_t fcoef_ctl_tbl_rsp,
    input  logic         ctl_fload_tbl_valid,
    output logic         fload_ctl_tbl_ack,
    output gmb_tbl_rsp_t fload_ctl_tbl_rsp,
    input  logic         ctl_fgain_tbl_valid,
    output logic         fgain_ctl_tbl_ack,
    output gmb_tbl_rsp_t fgain_ctl_tbl_rsp,
    input  logic         ctl_facc_tbl_valid,
    output logic         facc_ctl_tbl_ack,
    output gmb_tbl_rsp_t facc_ctl_tbl_rsp
);

  localparam int unsigned ToneBits = LOG2N_MAX - 1;
  localparam int unsigned TonesMax = 1 << ToneBits;
  localparam int unsigned LoadWordBits = ToneBits - NibbleSelWidth;
  localparam int unsigned LoadEntryBits = LoadWordBits + 1;
  localparam int unsigned CoefDepth = NUM_LINES * TonesMax;
  localparam int unsigned LoadDepth = NUM_LINES * LoadBanks * (TonesMax / TonesPerLoadWord);
  localparam int unsigned CoefAddrWidth = $clog2(CoefDepth);
  localparam int unsigned LoadAddrWidth = $clog2(LoadDepth);
  localparam int unsigned WordWidth = ApbDataWidth;
  localparam int unsigned CoefWord1ImWidth = 24;
  localparam int unsigned CoefWord1ShiftLow = 24;

  // Table data as seen by software
  function automatic logic [TableDataWidth-1:0] coef_to_table(input gmb_feq_coef_t coef);
    logic [WordWidth-1:0] word0;
    logic [WordWidth-1:0] word1;
    word0 = WordWidth'($signed(coef.re[CoefExtWidth-1:GuardBits]));
    word1 = '0;
    word1[CoefWord1ImWidth-1:0] = CoefWord1ImWidth'($signed(coef.im[CoefExtWidth-1:GuardBits]));
    word1[CoefWord1ShiftLow+:FeqExpWidth] = coef.shift;
    return {word1, word0};
  endfunction

  // Pair 0 and 1 are the sums while the line trains, else the power and zero
  function automatic logic [TableDataWidth-1:0] acc_to_table(input gmb_feq_acc_t acc,
                                                             input logic pair, input logic sums);
    if (sums) begin
      return pair ? TableDataWidth'($signed(acc.im)) : TableDataWidth'($signed(acc.re));
    end
    return pair ? '0 : TableDataWidth'(acc[PowerWidth-1:0]);
  endfunction

  logic                               coef_serve;
  logic                               coef_access_q;
  logic                               coef_ack_q;
  logic                               coef_read_q;
  logic                               coef_ram_en;
  logic                               coef_ram_we;
  logic          [ CoefAddrWidth-1:0] coef_ram_addr;
  gmb_feq_coef_t                      coef_ram_wdata;
  gmb_feq_coef_t                      coef_ram_rdata;
  logic          [TableDataWidth-1:0] coef_rsp_q;

  logic                               acc_serve;
  logic                               acc_access_q;
  logic                               acc_ack_q;
  logic                               acc_pair_q;
  logic                               acc_sums_q;
  logic                               acc_ram_en;
  logic          [ CoefAddrWidth-1:0] acc_ram_addr;
  gmb_feq_acc_t                       acc_ram_rdata;
  logic          [TableDataWidth-1:0] acc_rsp_q;
  logic                               req_acc_sums;

  logic                               load_serve;
  logic                               load_access_q;
  logic                               load_ack_q;
  logic                               load_read_q;
  logic                               load_ram_en;
  logic                               load_ram_we;
  logic          [ LoadAddrWidth-1:0] load_ram_addr;
  logic          [ LoadWordWidth-1:0] load_ram_wdata;
  logic          [ LoadWordWidth-1:0] load_ram_rdata;
  logic          [ LoadWordWidth-1:0] load_rsp_q;

  logic                               gain_serve;
  logic                               gain_ack_q;
  logic          [  FeqGainWidth-1:0] gain_rsp_q;
  logic          [  FeqGainWidth-1:0] gain_q          [NUM_LINES][GainEntries];
  logic          [  FeqGainWidth-1:0] req_gain;
  logic          [  GainSelWidth-1:0] req_gain_entry;
  logic                               unused_req_bits;

  assign req_gain_entry = ctl_tbl_req.entry[GainSelWidth-1:0];

  // Slot claims
  // A RAM access waits for the read slot and then holds off until its
  // acknowledge has gone out, because control drops valid only after it.
  assign coef_serve     = ctl_fcoef_tbl_valid && tone_slot && !coef_access_q && !coef_ack_q;
  assign load_serve     = ctl_fload_tbl_valid && tone_slot && !load_access_q && !load_ack_q;
  assign acc_serve      = ctl_facc_tbl_valid && tone_slot && !acc_access_q && !acc_ack_q;
  assign gain_serve     = ctl_fgain_tbl_valid && !gain_ack_q;
  assign tbl_slot_claim = coef_serve || load_serve || acc_serve;

  // Coefficient RAM
  // An APB write clears the guard bits below the 18-bit mantissas.
  assign coef_ram_en    = tone_read || coef_serve || write_coef;
  assign coef_ram_we    = (coef_serve && ctl_tbl_req.write) || write_coef;

  always_comb begin
    if (write_coef) begin
      coef_ram_wdata = write_coef_data;
    end else begin
      coef_ram_wdata.re = {ctl_tbl_req.wdata[FeqCoefWidth-1:0], GuardBits'(0)};
      coef_ram_wdata.im = {ctl_tbl_req.wdata[WordWidth+:FeqCoefWidth], GuardBits'(0)};
      coef_ram_wdata.shift = ctl_tbl_req.wdata[WordWidth+CoefWord1ShiftLow+:FeqExpWidth];
    end
  end

  always_comb begin
    if (coef_serve) begin
      coef_ram_addr = CoefAddrWidth'({ctl_tbl_req.line, ctl_tbl_req.entry[ToneBits-1:0]});
    end else if (write_coef) begin
      coef_ram_addr = CoefAddrWidth'({write_line, write_index[ToneBits-1:0]});
    end else begin
      coef_ram_addr = CoefAddrWidth'({tone_line, tone_index[ToneBits-1:0]});
    end
  end

  gmb_ram_sp #(
      .DEPTH(CoefDepth),
      .WIDTH(CoefEntryWidth)
  ) u_coef_ram (
      .clk      (clk),
      .ram_en   (coef_ram_en),
      .ram_we   (coef_ram_we),
      .ram_addr (coef_ram_addr),
      .ram_wdata(coef_ram_wdata),
      .ram_rdata(coef_ram_rdata)
  );

  assign tbl_coef   = coef_ram_rdata;

  // Accumulator RAM, read-only from the window
  // A window entry is two pairs per tone, so the tone is the entry without
  // its lowest bit.
  assign acc_ram_en = tone_read || acc_serve || write_acc;

  always_comb begin
    if (acc_serve) begin
      acc_ram_addr = CoefAddrWidth'({ctl_tbl_req.line, ctl_tbl_req.entry[ToneBits:1]});
    end else if (write_acc) begin
      acc_ram_addr = CoefAddrWidth'({write_line, write_index[ToneBits-1:0]});
    end else begin
      acc_ram_addr = CoefAddrWidth'({tone_line, tone_index[ToneBits-1:0]});
    end
  end

  gmb_ram_sp #(
      .DEPTH(CoefDepth),
      .WIDTH(AccEntryWidth)
  ) u_acc_ram (
      .clk      (clk),
      .ram_en   (acc_ram_en),
      .ram_we   (write_acc),
      .ram_addr (acc_ram_addr),
      .ram_wdata(write_acc_data),
      .ram_rdata(acc_ram_rdata)
  );

  assign tbl_acc = acc_ram_rdata;

  always_comb begin
    req_acc_sums = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (ctl_tbl_req.line == LineWidth'(line)) begin
        req_acc_sums = line_acc_sums[line];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_serve) begin
      acc_pair_q <= ctl_tbl_req.entry[0];
      acc_sums_q <= req_acc_sums;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_access_q) begin
      acc_rsp_q <= acc_to_table(acc_ram_rdata, acc_pair_q, acc_sums_q);
    end
  end

  assign facc_ctl_tbl_ack       = acc_ack_q;
  assign facc_ctl_tbl_rsp.rdata = acc_rsp_q;
  assign facc_ctl_tbl_rsp.err   = 1'b0;

  // Loading RAM, two banks per line
  assign load_ram_en            = tone_read || load_serve;
  assign load_ram_we            = load_serve && ctl_tbl_req.write;
  assign load_ram_wdata         = ctl_tbl_req.wdata[LoadWordWidth-1:0];

  always_comb begin
    if (load_serve) begin
      load_ram_addr = LoadAddrWidth'({ctl_tbl_req.line, ctl_tbl_req.entry[LoadEntryBits-1:0]});
    end else begin
      load_ram_addr = LoadAddrWidth'({tone_line, tone_bank, tone_index[ToneBits-1:NibbleSelWidth]});
    end
  end

  gmb_ram_sp #(
      .DEPTH(LoadDepth),
      .WIDTH(LoadWordWidth)
  ) u_load_ram (
      .clk      (clk),
      .ram_en   (load_ram_en),
      .ram_we   (load_ram_we),
      .ram_addr (load_ram_addr),
      .ram_wdata(load_ram_wdata),
      .ram_rdata(load_ram_rdata)
  );

  assign tbl_load_word = load_ram_rdata;

  // Window handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_access_q <= 1'b0;
      coef_ack_q    <= 1'b0;
      load_access_q <= 1'b0;
      load_ack_q    <= 1'b0;
      acc_access_q  <= 1'b0;
      acc_ack_q     <= 1'b0;
      gain_ack_q    <= 1'b0;
    end else begin
      coef_access_q <= coef_serve;
      coef_ack_q    <= coef_access_q;
      load_access_q <= load_serve;
      load_ack_q    <= load_access_q;
      acc_access_q  <= acc_serve;
      acc_ack_q     <= acc_access_q;
      gain_ack_q    <= gain_serve;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_serve) begin
      coef_read_q <= !ctl_tbl_req.write;
    end
  end

  always_ff @(posedge clk) begin
    if (load_serve) begin
      load_read_q <= !ctl_tbl_req.write;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_access_q) begin
      coef_rsp_q <= coef_read_q ? coef_to_table(coef_ram_rdata) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_access_q) begin
      load_rsp_q <= load_read_q ? load_ram_rdata : '0;
    end
  end

  assign fcoef_ctl_tbl_ack       = coef_ack_q;
  assign fcoef_ctl_tbl_rsp.rdata = coef_rsp_q;
  assign fcoef_ctl_tbl_rsp.err   = 1'b0;
  assign fload_ctl_tbl_ack       = load_ack_q;
  assign fload_ctl_tbl_rsp.rdata = TableDataWidth'(load_rsp_q);
  assign fload_ctl_tbl_rsp.err   = 1'b0;

  // Gains, unity after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int entry = 0; entry < GainEntries; entry++) begin
          gain_q[line][entry] <= FeqGainWidth'(GainUnity);
        end
      end
    end else if (gain_serve && ctl_tbl_req.write) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (ctl_tbl_req.line == LineWidth'(line)) begin
          gain_q[line][req_gain_entry] <= ctl_tbl_req.wdata[FeqGainWidth-1:0];
        end
      end
    end
  end

  always_comb begin
    req_gain   = '0;
    gain_value = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (ctl_tbl_req.line == LineWidth'(line)) begin
        req_gain = gain_q[line][req_gain_entry];
      end
      if (gain_line == LineWidth'(line)) begin
        gain_value = gain_q[line][gain_bits];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gain_serve) begin
      gain_rsp_q <= req_gain;
    end
  end

  assign fgain_ctl_tbl_ack       = gain_ack_q;
  assign fgain_ctl_tbl_rsp.rdata = TableDataWidth'(unsigned'(WordWidth'($signed(gain_rsp_q))));
  assign fgain_ctl_tbl_rsp.err   = 1'b0;

  // Only the line-card build leaves the top tone index bit unused.
  assign unused_req_bits         = ^{ctl_tbl_req.entry, ctl_tbl_req.wdata, tone_index, write_index};

endmodule
