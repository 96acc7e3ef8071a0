// Register window of the pilot tracker, one per line

module gmb_trk_regs
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter int unsigned NUM_LINES = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic         ctl_trk_tbl_valid,
    input  gmb_tbl_req_t ctl_tbl_req,
    output logic         trk_ctl_tbl_ack,
    output gmb_tbl_rsp_t trk_ctl_tbl_rsp,

    input trk_line_stat_t [NUM_LINES-1:0]                 loop_stat,
    input trk_coef_t      [NUM_LINES-1:0][ PilotsMax-1:0] coef,
    input logic           [NUM_LINES-1:0][DropsWidth-1:0] drop_count,

    output trk_line_cfg_t [NUM_LINES-1:0] loop_cfg,
    output logic          [NUM_LINES-1:0] pilot_write
);

  localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;
  localparam logic [LineIndexWidth-1:0] LineMask = LineIndexWidth'(NUM_LINES - 1);
  localparam int unsigned Words = 1 << RegWordWidth;
  localparam int unsigned WordBits = ApbDataWidth;
  localparam int unsigned GearAcqLsb = 0;
  localparam int unsigned GearWideLsb = 8;
  localparam int unsigned LockLossLsb = 8;
  localparam int unsigned PilotEnableBit = 16;

  typedef logic [WordBits-1:0] word_t;

  logic                                serve;
  logic                                ack_q;
  logic           [LineIndexWidth-1:0] req_line;
  logic           [  RegWordWidth-1:0] req_word;
  logic                                req_in_window;
  word_t                               req_wdata;
  logic                                write_ok;
  logic                                read_ok;
  word_t                               read_word;
  trk_line_cfg_t                       cfg_now;
  trk_line_stat_t                      stat_now;
  trk_coef_t      [     PilotsMax-1:0] coef_now;
  gmb_tbl_rsp_t                        rsp_q;
  logic           [               2:0] bin_offset;

  assign serve         = ctl_trk_tbl_valid && !ack_q;
  assign req_line      = LineIndexWidth'(ctl_tbl_req.line) & LineMask;
  assign req_word      = ctl_tbl_req.entry[RegWordWidth-1:0];
  assign req_in_window = (ctl_tbl_req.entry < TableAddrWidth'(Words));
  assign req_wdata     = ctl_tbl_req.wdata[WordBits-1:0];
  assign cfg_now       = loop_cfg[req_line&LineMask];
  assign stat_now      = loop_stat[req_line&LineMask];
  assign coef_now      = coef[req_line&LineMask];
  assign bin_offset    = 3'(req_word - RegWordWidth'(RegBin0));

  // Writable words and their value ranges
  always_comb begin
    write_ok = 1'b0;
    if (req_in_window) begin
      unique case (int'(req_word))
        RegPilot0, RegPilot1, RegGear, RegMix, RegKa, RegKpWide, RegKiWide, RegKpNarrow,
            RegKiNarrow, RegLockThresh, RegLossThresh, RegVcxoStart:
        write_ok = 1'b1;
        RegCapture:
        write_ok = (req_wdata[CaptureLog2Width-1:0] <= CaptureLog2Width'(CaptureLog2Max));
        RegLock:
        write_ok = (req_wdata[0+:LockCountWidth] != '0) &&
            (req_wdata[LockLossLsb+:LockCountWidth] != '0);
        default: write_ok = 1'b0;
      endcase
      if ((int'(req_word) == RegMix) && (req_wdata[MixWidth-1:0] > MixWidth'(MixOne))) begin
        write_ok = 1'b0;
      end
    end
  end

  // Read side
  always_comb begin
    read_ok   = req_in_window;
    read_word = '0;
    unique case (int'(req_word))
      RegPilot0, RegPilot1: begin
        read_word[PilotIndexWidth-1:0] = cfg_now.pilot[req_word[0]].index;
        read_word[PilotEnableBit] = cfg_now.pilot[req_word[0]].enable;
      end
      RegGear: begin
        read_word[GearAcqLsb+:GearLenWidth]  = cfg_now.gain.acq_len;
        read_word[GearWideLsb+:GearLenWidth] = cfg_now.gain.wide_len;
      end
      RegCapture: read_word[CaptureLog2Width-1:0] = cfg_now.gain.capture_log2;
      RegMix: read_word[MixWidth-1:0] = cfg_now.gain.mix;
      RegKa: read_word[GainWidth-1:0] = cfg_now.gain.ka;
      RegKpWide: read_word[GainWidth-1:0] = cfg_now.gain.kp_wide;
      RegKiWide: read_word[GainWidth-1:0] = cfg_now.gain.ki_wide;
      RegKpNarrow: read_word[GainWidth-1:0] = cfg_now.gain.kp_narrow;
      RegKiNarrow: read_word[GainWidth-1:0] = cfg_now.gain.ki_narrow;
      RegLock: begin
        read_word[0+:LockCountWidth] = cfg_now.gain.lock_count;
        read_word[LockLossLsb+:LockCountWidth] = cfg_now.gain.loss_count;
      end
      RegLockThresh: read_word[ThreshWidth-1:0] = cfg_now.gain.lock_thresh;
      RegLossThresh: read_word[ThreshWidth-1:0] = cfg_now.gain.loss_thresh;
      RegVcxoStart: read_word[VcxoWidth-1:0] = cfg_now.vcxo_start;
      RegStatus: begin
        read_word[2:0] = stat_now.gear;
        read_word[3]   = stat_now.locked;
        read_word[4]   = stat_now.slip_pending;
        read_word[5]   = stat_now.stuff_pending;
        read_word[6]   = coef_now[0].valid;
        read_word[7]   = coef_now[1].valid;
      end
      RegTiming: read_word = word_t'(stat_now.timing);
      RegFreq: read_word = word_t'(stat_now.freq);
      RegWord: read_word[VcxoWidth-1:0] = stat_now.word;
      RegSlope: read_word = word_t'(stat_now.slope);
      RegPhase0, RegPhase0 + 1: read_word = stat_now.phase[req_word[0]^1'b1];
      RegError0, RegError0 + 1: read_word = word_t'(signed'(stat_now.error[req_word[0]^1'b1]));
      RegSymbols: read_word[SymbolsWidth-1:0] = stat_now.symbols;
      RegDrops: read_word[DropsWidth-1:0] = drop_count[req_line&LineMask];
      default: begin
        if ((int'(req_word) >= RegCos0) && (int'(req_word) < RegRecip0)) begin
          // COS and SIN of both pilots, low word first
          read_word = WordBits'(64'(req_word[1] ? coef_now[req_word[2]].sin :
                                          coef_now[req_word[2]].cos) >>
                                (req_word[0] ? WordBits : 0));
        end else if ((int'(req_word) >= RegRecip0) && (int'(req_word) < RegBin0)) begin
          read_word = WordBits'(64'(coef_now[req_word[1]].recip) >> (req_word[0] ? WordBits : 0));
        end else if ((int'(req_word) >= RegBin0) && (int'(req_word) <= RegBinLast)) begin
          // Bins: offset bit 0 picks the high word, bit 1 the imaginary part, bit 2 the pilot
          read_word = WordBits'(64'(signed'(bin_offset[1] ? stat_now.bin_im[bin_offset[2]] :
                                            stat_now.bin_re[bin_offset[2]])) >>
                                (bin_offset[0] ? WordBits : 0));
        end else begin
          read_ok = 1'b0;
        end
      end
    endcase
  end

  // Answer the cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q       <= 1'b0;
      rsp_q       <= '0;
      pilot_write <= '0;
    end else begin
      ack_q       <= serve;
      pilot_write <= '0;
      if (serve) begin
        rsp_q <= '0;
        if (ctl_tbl_req.write) begin
          rsp_q.err <= !write_ok;
          if (write_ok && ((int'(req_word) == RegPilot0) || (int'(req_word) == RegPilot1))) begin
            pilot_write[req_line&LineMask] <= 1'b1;
          end
        end else begin
          rsp_q.err <= !read_ok;
          rsp_q.rdata[WordBits-1:0] <= read_ok ? read_word : '0;
        end
      end
    end
  end

  assign trk_ctl_tbl_ack = ack_q;
  assign trk_ctl_tbl_rsp = rsp_q;

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        loop_cfg[line].pilot <= '0;
        loop_cfg[line].vcxo_start <= '0;
        loop_cfg[line].gain <= '{
            acq_len: AcqLenReset,
            wide_len: WideLenReset,
            capture_log2: CaptureLog2Reset,
            mix: MixReset,
            ka: KaReset,
            kp_wide: KpWideReset,
            ki_wide: KiWideReset,
            kp_narrow: KpNarrowReset,
            ki_narrow: KiNarrowReset,
            lock_count: LockCountReset,
            loss_count: LossCountReset,
            lock_thresh: LockThreshReset,
            loss_thresh: LossThreshReset
        };
      end
    end else if (serve && ctl_tbl_req.write && write_ok) begin
      unique case (int'(req_word))
        RegPilot0, RegPilot1: begin
          loop_cfg[req_line&LineMask].pilot[req_word[0]].index  <= req_wdata[PilotIndexWidth-1:0];
          loop_cfg[req_line&LineMask].pilot[req_word[0]].enable <= req_wdata[PilotEnableBit];
        end
        RegGear: begin
          loop_cfg[req_line&LineMask].gain.acq_len  <= req_wdata[GearAcqLsb+:GearLenWidth];
          loop_cfg[req_line&LineMask].gain.wide_len <= req_wdata[GearWideLsb+:GearLenWidth];
        end
        RegCapture:
        loop_cfg[req_line&LineMask].gain.capture_log2 <= req_wdata[CaptureLog2Width-1:0];
        RegMix: loop_cfg[req_line&LineMask].gain.mix <= req_wdata[MixWidth-1:0];
        RegKa: loop_cfg[req_line&LineMask].gain.ka <= req_wdata[GainWidth-1:0];
        RegKpWide: loop_cfg[req_line&LineMask].gain.kp_wide <= req_wdata[GainWidth-1:0];
        RegKiWide: loop_cfg[req_line&LineMask].gain.ki_wide <= req_wdata[GainWidth-1:0];
        RegKpNarrow: loop_cfg[req_line&LineMask].gain.kp_narrow <= req_wdata[GainWidth-1:0];
        RegKiNarrow: loop_cfg[req_line&LineMask].gain.ki_narrow <= req_wdata[GainWidth-1:0];
        RegLock: begin
          loop_cfg[req_line&LineMask].gain.lock_count <= req_wdata[0+:LockCountWidth];
          loop_cfg[req_line&LineMask].gain.loss_count <= req_wdata[LockLossLsb+:LockCountWidth];
        end
        RegLockThresh: loop_cfg[req_line&LineMask].gain.lock_thresh <= req_wdata[ThreshWidth-1:0];
        RegLossThresh: loop_cfg[req_line&LineMask].gain.loss_thresh <= req_wdata[ThreshWidth-1:0];
        default: loop_cfg[req_line&LineMask].vcxo_start <= req_wdata[VcxoWidth-1:0];
      endcase
    end
  end

endmodule
