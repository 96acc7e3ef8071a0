# Top-level tests of each build, one name:seed per entry

# The testbench top and the line it prints when every check passed
TB_TOP := tb_top
TB_PASS_LINE := GMB-RESULT PASS

TESTS_COMMON := \
	smoke:1 \
	sizes:1 \
	slip_bank:1 \
	slip_bank:2 \
	backpressure:1 \
	backpressure:2 \
	buffer_room:1 \
	fft_faults:1 \
	fft_faults:2 \
	reset:1 \
	reset:2 \
	regs:1 \
	rate:1 \
	load_swap:1 \
	tables:1 \
	ref_slope:1 \
	ref_lines:1 \
	frame_change:1 \
	overrun:1 \
	noise:1 \
	gain_swap:1 \
	stuff_refused:1 \
	bank_pending:1 \
	bank_pending:2

# FEQ training, adaptation and error power, and the correlator
TESTS_TRAIN := \
	regs_train:1 \
	feq_train:1 \
	feq_adapt:1 \
	epower:1 \
	train_epoch:1 \
	cor:1 \
	teq_train:1 \
	slv_interlock:1 \
	train_singular:1

# Pilot loop closed through the VCXO: +100 ppm on seed 1, -100 ppm on seed 2
TESTS_TRACK := \
	track:1 \
	track:2 \
	track_expiry:1 \
	track_drops:1 \
	track_gears:1 \
	track_limits:1 \
	track_arm:1 \
	track_arm:2 \
	track_pilot_off:1 \
	track_top_tone:1 \
	track_top_tone:2 \
	track_empty_tone:1

# A line-card symbol at N = 4,096 and CE = 640 lasts 52,096 cycles. Lock may
# take up to 104 symbols and 40 more are judged after it, so the tracking tests
# need about 7.9 million cycles at worst.
TB_PLUSARGS_track := +MAX_CYCLES=9000000
TB_PLUSARGS_track_gears := +MAX_CYCLES=5000000
TB_PLUSARGS_track_pilot_off := +MAX_CYCLES=3000000
TB_PLUSARGS_track_top_tone := +MAX_CYCLES=3000000
TB_PLUSARGS_track_empty_tone := +MAX_CYCLES=3000000

# Lock target on the RTL at the largest sizes, run by make track-full and kept
# out of CI. A symbol at N = 16,384 lasts about 97,000 cycles.
TESTS_TRACK_FULL_CPE := track_n16k_ce0:1 track_n16k_ce0:2 track_n16k_ce1280:1 track_n16k_ce1280:2 \
	track_n512:1 track_n512:2
TESTS_TRACK_FULL_LC := track_n8k:1 track_n8k:2 track_n512:1 track_n512:2
TB_PLUSARGS_track_n16k_ce0 := +TRACK_LOG2N=14 +TRACK_CE=0 +MAX_CYCLES=16000000
TB_PLUSARGS_track_n16k_ce1280 := +TRACK_LOG2N=14 +TRACK_CE=1280 +MAX_CYCLES=16000000
TB_PLUSARGS_track_n8k := +TRACK_LOG2N=13 +TRACK_CE=640 +MAX_CYCLES=16000000
TB_PLUSARGS_track_n512 := +TRACK_LOG2N=9 +TRACK_CE=40 +MAX_CYCLES=3000000

# The condition with the largest 99th percentile in make lock (CE = 1,280 at
# +100 ppm), on eight noise seeds
TESTS_TRACK_FULL_CPE += track_n16k_worst:1 track_n16k_worst:2 track_n16k_worst:3 \
	track_n16k_worst:4 track_n16k_worst:5 track_n16k_worst:6 track_n16k_worst:7 track_n16k_worst:8
TB_PLUSARGS_track_n16k_worst := +TRACK_LOG2N=14 +TRACK_CE=1280 +TRACK_SIGN=1 +MAX_CYCLES=16000000

# Full-scale pilot on the highest tone at each build's largest N
TESTS_TRACK_FULL_CPE += track_top_tone_n16k:1 track_top_tone_n16k:2
TESTS_TRACK_FULL_LC += track_top_tone_n8k:1 track_top_tone_n8k:2
TB_PLUSARGS_track_top_tone_n16k := +TRACK_LOG2N=14 +TRACK_CE=1280 +MAX_CYCLES=16000000
TB_PLUSARGS_track_top_tone_n8k := +TRACK_LOG2N=13 +TRACK_CE=640 +MAX_CYCLES=16000000

TESTS_CPE := $(TESTS_COMMON) $(TESTS_TRAIN) $(TESTS_TRACK)
TESTS_LC := $(TESTS_COMMON) $(TESTS_TRAIN) $(TESTS_TRACK) train_lines:1 track_lines:1

# Implementation noise on coefficients the FEQ trained, held and then adapting, every size in one run
TESTS_CPE += noise_trained:1
TESTS_LC += noise_trained:1
TB_PLUSARGS_noise_trained := +MAX_CYCLES=8000000

# Line life cycle: retraining beside running lines, resets in traffic, table meetings, random configuration
TESTS_LINES := \
	retrain_512:1 \
	soft_reset_each:1 \
	global_reset_busy:1 \
	global_reset_busy:2 \
	table_meet:1 \
	random_config:1 \
	random_config:2 \
	random_config:3 \
	teq_disable_write:1
TESTS_CPE += $(TESTS_LINES)
TESTS_LC += $(TESTS_LINES)
TB_PLUSARGS_random_config := +MAX_CYCLES=4000000

# Training sequencer: lock and restarts, the whole sequence, each step alone, failures, soft resets,
# and the line card brought up from reset
TESTS_TSEQ := \
	tseq_lock:1 \
	tseq_full:1 \
	tseq_steps:1 \
	tseq_fail:1 \
	tseq_soft_reset:1 \
	tseq_ppm:1 \
	tseq_ppm:2 \
	tseq_adapt:1 \
	tseq_stale_lock:1
TESTS_CPE += $(TESTS_TSEQ)
TESTS_LC += $(TESTS_TSEQ) bringup:1

# Sequencer: the reference symbol lost or discarded after the framer, so REFERENCE times out
TESTS_SEQFAULT := \
	tseq_ref_lost:1 \
	tseq_ref_tag:1 \
	tseq_ref_lost_full:1
TESTS_CPE += $(TESTS_SEQFAULT)
TESTS_LC += $(TESTS_SEQFAULT)

# Faults the other tests let through: power-on state from several random
# starts, and correlator restarts while the job clamps its sums
TESTS_SIGNOFF := \
	power_on:1 \
	power_on:2 \
	power_on:3 \
	power_on:4 \
	power_on:5 \
	power_on:6 \
	power_on:7 \
	power_on:8 \
	cor_restart:1
TB_PLUSARGS_cor_restart := +MAX_CYCLES=8000000
TESTS_CPE += $(TESTS_SIGNOFF)
TESTS_LC += $(TESTS_SIGNOFF)
