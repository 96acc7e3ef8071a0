# Integration bench of the line card and the upstream canceller, one name:seed per entry

# tb.f holds both designs, both checker sets and both testbenches, so the
# shared wrappers in rtl/common are compiled once. Only the memory models go
# beside it. Both tops start from a random state.
VEC_INT_TOP := tb_vec_int
VEC_INT_LIST := $(ROOT)/dv/vec/int/tb.f
VEC_INT_RANDOM_START := gmb_eq_lc gmb_vec

TESTS_VEC_INT := \
	vec_int_fext:1 \
	vec_int_retrain_512:1

# A symbol at N = 8,192 and CE = 0 lasts 90,112 cycles. The crosstalk test runs
# about 22 symbol times, with 49,152 coefficient writes between its windows.
TB_PLUSARGS_vec_int_fext := +MAX_CYCLES=4000000
TB_PLUSARGS_vec_int_retrain_512 := +MAX_CYCLES=4000000
