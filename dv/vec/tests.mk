# Top-level tests of the vectoring block, one name:seed per entry

TESTS_VEC := \
	vec_smoke:1 \
	vec_steady_us:1 \
	vec_steady_ds:1 \
	vec_converge_us:1 \
	vec_converge_ds:1 \
	vec_join_leave:1 \
	vec_mixed_n:1 \
	vec_members:1 \
	vec_members:2 \
	vec_seq_wrap:1 \
	vec_sync_drop:1 \
	vec_sync_behind:1 \
	vec_sync_behind:2 \
	vec_row_meet:1 \
	vec_err_queue:1 \
	vec_flush_reset:1 \
	vec_flush_reset:2 \
	vec_flush_tail:1 \
	vec_flush_tail:2 \
	vec_flush_due:1 \
	vec_flush_due:2 \
	vec_flush_sync:1 \
	vec_flush_sync:2 \
	vec_flush_behind:1 \
	vec_flush_behind:2 \
	vec_busy_window:1 \
	vec_busy_window:2 \
	vec_skip_behind:1 \
	vec_skip_behind:2 \
	vec_regs:1 \
	vec_rate:1 \
	vec_random:1 \
	vec_random:2

# The register test reads the software header, found from the repository root
TB_PLUSARGS_vec_regs := +VEC_REGS_H=$(ROOT)/sw/gmb_vec_regs.h

# Five sets of four lines at N = 8,192 and the CE = 0 pace take about 450,000 cycles
TB_PLUSARGS_vec_rate := +MAX_CYCLES=3000000
TB_PLUSARGS_vec_mixed_n := +MAX_CYCLES=3000000
