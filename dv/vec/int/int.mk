# Integration bench of the line card and the upstream canceller, one name:seed per entry

# tb.f holds both designs, both checker sets and both testbenches, so the
# shared wrappers in rtl/common are compiled once. Only the memory models go
# beside it. Both tops start from a random state.
VEC_INT_TOP := tb_vec_int
VEC_INT_LIST := $(ROOT)/dv/vec/int/tb.f
VEC_INT_RANDOM_START := gmb_eq_lc gmb_vec

TESTS_VEC_INT := \
	vec_int_fext:1 \
	vec_int_fext:2 \
	vec_int_retrain_512:1 \
	vec_int_retrain_512:2 \
	vec_int_retrain_512_ce0:2

# The retraining beside vectored lines at CE = 0 fills the FEQ's eight
# descriptors, so it fails until the line card's descriptor FIFO is deeper.

# A symbol at N = 8,192 and CE = 0 lasts 90,112 cycles. The crosstalk test runs
# about 23 symbol times, with 49,152 coefficients (98,304 APB writes) loaded
# between its windows.
TB_PLUSARGS_vec_int_fext := +MAX_CYCLES=4000000
TB_PLUSARGS_vec_int_retrain_512 := +MAX_CYCLES=4000000
TB_PLUSARGS_vec_int_retrain_512_ce0 := +MAX_CYCLES=4000000
