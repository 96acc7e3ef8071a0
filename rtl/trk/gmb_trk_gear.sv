// Gear and lock steps of the loop update
//
// Both steps are combinational on the working copy of the line state. The
// sequencer takes the gear result in its gear step and the lock result one
// step later, so lock already sees the gear that the gear step left and the
// symbol that ends the wide gear counts toward lock.

module gmb_trk_gear
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
(
    input trk_loop_state_t                  state,
    input trk_loop_gain_t                   cfg,
    input logic            [ PilotsMax-1:0] take,
    input logic                             start,
    input logic            [Log2nWidth-1:0] log2n,
    input phase_t          [ PilotsMax-1:0] residual,

    output trk_gear_state_t                      gear_state,
    output logic                                 capture_done,
    output trk_gear_e                            lock_gear,
    output logic            [LockCountWidth-1:0] lock_run,
    output logic                                 lock_locked,
    output logic                                 lock,
    output logic                                 lock_lost
);

  typedef logic signed [CaptureSumWidth-1:0] capture_sum_t;

  // Gains and the phase side of the state belong to other steps
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.mix,
    cfg.ka,
    cfg.kp_wide,
    cfg.ki_wide,
    cfg.kp_narrow,
    cfg.ki_narrow,
    state.freq,
    state.word,
    state.ref_phase,
    state.ref_valid[PilotsMax-1:1],
    state.timing_seq,
    state.phase,
    state.error,
    state.sym_bins
  };

  function automatic logic [31:0] magnitude(input timing_t value);
    return value[TimingWidth-1] ? 32'(-value) : 32'(value);
  endfunction

  // Gear count, capture sums and gear changes
  always_comb begin
    gear_state.gear = state.gear;
    gear_state.timing = state.timing;
    gear_state.capture_sum = state.capture_sum;
    gear_state.count = state.count;
    gear_state.lock_run = state.lock_run;
    gear_state.locked = state.locked;
    gear_state.averaged = state.averaged;
    gear_state.log2n = state.log2n;
    capture_done = 1'b0;
    gear_state.symbols = (state.symbols == '1) ? state.symbols : state.symbols + 1'b1;

    if (start) begin
      gear_state.timing = '0;
      gear_state.count = '0;
      gear_state.lock_run = '0;
      gear_state.locked = 1'b0;
      gear_state.averaged = 1'b0;
      gear_state.capture_sum = '0;
      gear_state.log2n = log2n;
      gear_state.gear = (take[0] && (cfg.acq_len != '0)) ? GearAcquire : GearCapture;
    end else begin
      unique case (state.gear)
        GearAcquire: begin
          gear_state.count = state.count + 1'b1;
          if (state.count + 1'b1 >= cfg.acq_len) begin
            gear_state.count = '0;
            if (state.averaged) begin
              gear_state.gear = (cfg.wide_len != '0) ? GearWide : GearNarrow;
            end else begin
              gear_state.gear = GearCapture;
              gear_state.timing = '0;
              gear_state.capture_sum = '0;
            end
          end
        end
        GearCapture: begin
          gear_state.count = state.count + 1'b1;
          for (int pilot = 0; pilot < PilotsMax; pilot++) begin
            if (take[pilot]) begin
              gear_state.capture_sum[pilot] = state.capture_sum[pilot] +
                  capture_sum_t'(signed'(residual[pilot]));
            end
          end
          if (state.count + 1'b1 >= (GearLenWidth'(1) << cfg.capture_log2)) begin
            capture_done = 1'b1;
            gear_state.count = '0;
            gear_state.averaged = 1'b1;
            gear_state.gear = (cfg.wide_len != '0) ? GearWide : GearNarrow;
          end
        end
        GearWide: begin
          gear_state.count = state.count + 1'b1;
          if (state.count + 1'b1 >= cfg.wide_len) begin
            gear_state.count = '0;
            gear_state.gear  = GearNarrow;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Lock and loss of lock, in the narrow gear only
  always_comb begin
    lock_gear = state.gear;
    lock_run = state.lock_run;
    lock_locked = state.locked;
    lock = 1'b0;
    lock_lost = 1'b0;
    if (state.gear == GearNarrow) begin
      if (!state.locked) begin
        if (magnitude(state.timing) <= 32'(cfg.lock_thresh)) begin
          lock_run = state.lock_run + 1'b1;
          if (state.lock_run + 1'b1 >= cfg.lock_count) begin
            lock_run = '0;
            lock_locked = 1'b1;
            lock = 1'b1;
          end
        end else begin
          lock_run = '0;
        end
      end else if (magnitude(state.timing) > 32'(cfg.loss_thresh)) begin
        lock_run = state.lock_run + 1'b1;
        if (state.lock_run + 1'b1 >= cfg.loss_count) begin
          lock_run = '0;
          lock_locked = 1'b0;
          lock_lost = 1'b1;
          if (state.ref_valid[0] && (cfg.acq_len != '0)) begin
            lock_gear = GearAcquire;
          end else if (cfg.wide_len != '0) begin
            lock_gear = GearWide;
          end
        end
      end else begin
        lock_run = '0;
      end
    end
  end

endmodule
