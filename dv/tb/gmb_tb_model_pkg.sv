// Reference, channel, FFT and VCXO models imported from C

package gmb_tb_model_pkg;

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ModelLinesMax = 4;
  localparam int unsigned ModelTapsMax = 32;
  localparam int unsigned ModelNMax = 16384;

  // Block model
  import "DPI-C" function void gmb_m_init(
    input int num_lines,
    input int log2n_max,
    input int samples_per_beat
  );
  import "DPI-C" function void gmb_m_reset();
  import "DPI-C" function void gmb_m_quiescent(input int yes);
  import "DPI-C" function int gmb_m_apb(
    input int write,
    input int addr,
    input int wdata,
    input int strb,
    input int prdata_seen,
    input int pslverr_seen
  );
  import "DPI-C" function void gmb_m_afe_beat(
    input int line,
    input int s0,
    input int s1
  );
  import "DPI-C" function int gmb_m_period_left(input int line);
  import "DPI-C" function int gmb_m_fft_out_beat(
    input int line,
    input int tuser,
    input int d0,
    input int d1,
    input int last
  );
  import "DPI-C" function void gmb_m_fft_ret_wait(
    input int line,
    input int tuser
  );
  import "DPI-C" function void gmb_m_fft_ret_beat(
    input int line,
    input int tuser,
    input int re,
    input int im,
    input int last
  );
  import "DPI-C" function int gmb_m_dmp_beat(
    input int line,
    input int tuser,
    input int zr,
    input int zi,
    input int er,
    input int ei,
    input int last
  );
  import "DPI-C" function int gmb_m_final(input int drop_count_per_line[ModelLinesMax]);
  import "DPI-C" function int gmb_m_checks();

  // Transmitter and channel
  import "DPI-C" function void gmb_ch_config(
    input int  line,
    input int  log2n,
    input int  ce,
    input int  loop_id,
    input real snr_db,
    input int  seed
  );
  import "DPI-C" function void gmb_ch_set_bits(
    input int line,
    input int tone,
    input int bits
  );
  import "DPI-C" function int gmb_ch_next_sample(input int line);
  import "DPI-C" function int gmb_ch_tx_point(
    input  int line,
    input  int seq,
    input  int tone,
    output int re,
    output int im
  );
  import "DPI-C" function void gmb_ch_feq_coef(
    input  int line,
    input  int tone,
    input  int teq_taps [ModelTapsMax],
    input  int teq_shift,
    output int cr,
    output int ci,
    output int e
  );
  import "DPI-C" function int gmb_ch_clip_count(input int line);
  import "DPI-C" function void gmb_ch_stage_bits(
    input int line,
    input int tone,
    input int bits
  );
  import "DPI-C" function void gmb_ch_swap_at(
    input int line,
    input int symbol
  );
  import "DPI-C" function void gmb_ch_constant_power(
    input int line,
    input int enable
  );
  import "DPI-C" function int gmb_ch_power_gain(input int bits);

  // Periodic training source
  import "DPI-C" function void gmb_trn_config(
    input int  line,
    input int  log2n,
    input int  ce,
    input int  loop_id,
    input real snr_db,
    input int  seed
  );
  import "DPI-C" function void gmb_trn_constant(
    input int line,
    input int log2n,
    input int value
  );
  import "DPI-C" function void gmb_trn_data(
    input int line,
    input int on
  );
  import "DPI-C" function int gmb_trn_next_sample(input int line);
  import "DPI-C" function int gmb_trn_ref_word(
    input int line,
    input int word
  );
  import "DPI-C" function int gmb_trn_tx_point(
    input  int line,
    input  int seq,
    input  int tone,
    output int re,
    output int im
  );
  import "DPI-C" function real gmb_trn_decision_margin(
    input  int line,
    input  int log2_symbols,
    output int worst_tone
  );

  // FFT engine
  import "DPI-C" function void gmb_fft_symbol(
    input  int log2n,
    input  int samples[  ModelNMax],
    output int re     [ModelNMax/2],
    output int im     [ModelNMax/2]
  );

  // VCXO
  import "DPI-C" function void gmb_vcxo_config(
    input int  line,
    input real offset_ppm
  );
  import "DPI-C" function void gmb_vcxo_word(
    input int line,
    input int word
  );
  import "DPI-C" function int gmb_vcxo_period_q16(
    input int line,
    input int log2n_max,
    input int samples_per_beat
  );

  // Pilot tracker at the top level
  import "DPI-C" function int gmb_m_vcxo(
    input int line,
    input int word
  );
  import "DPI-C" function void gmb_track_result(
    input  int  line,
    output int  lock_symbols,
    output int  after_lock,
    output real rms_error,
    output real mean_error,
    output int  lost
  );
  import "DPI-C" function void gmb_track_counts(
    input  int line,
    output int updates,
    output int requests,
    output int locks,
    output int lock_losses
  );
  import "DPI-C" function real gmb_track_held_delay(input int line);
  import "DPI-C" function void gmb_track_rtl_meter(
    input  int  line,
    input  int  lock_symbol,
    input  int  capture_first,
    input  int  capture_count,
    output int  after_lock,
    output real rms_error,
    output real mean_error
  );

  // Tracking source
  import "DPI-C" function void gmb_trs_config(
    input int  line,
    input int  log2n,
    input int  ce,
    input int  bits,
    input int  pilot0,
    input int  pilot1,
    input real snr_db,
    input int  seed
  );
  import "DPI-C" function int gmb_trs_next_sample(input int line);
  import "DPI-C" function void gmb_trs_headroom(
    input int line,
    input int divisor
  );
  import "DPI-C" function void gmb_trs_pilot_scale(
    input int  line,
    input int  pilot,
    input real full_scale
  );
  import "DPI-C" function int gmb_trs_tx_point(
    input  int line,
    input  int seq,
    input  int tone,
    output int re,
    output int im
  );
  import "DPI-C" function void gmb_trs_feq_coef(
    input  int  line,
    input  int  tone,
    input  int  teq_taps [ModelTapsMax],
    input  int  teq_shift,
    input  real delay,
    output int  cr,
    output int  ci,
    output int  e
  );

  // Implementation noise
  import "DPI-C" function void gmb_noise_reset();
  import "DPI-C" function real gmb_noise_worst_db(input int log2n);

  // Register header
  import "DPI-C" function int gmb_hdr(input string name);

endpackage
