// Integration bench: line card, vectoring block, both checker sets and both testbenches
-F ../../../rtl/gmb_eq_lc.f
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/vec/gmb_vec_buffer_banks.sv
../../../rtl/vec/gmb_vec_buffer_sets.sv
../../../rtl/vec/gmb_vec_buffer.sv
../../../rtl/vec/gmb_vec_sync.sv
../../../rtl/vec/gmb_vec_matrix_cmul.sv
../../../rtl/vec/gmb_vec_matrix_path.sv
../../../rtl/vec/gmb_vec_matrix.sv
../../../rtl/vec/gmb_vec_coef_pend.sv
../../../rtl/vec/gmb_vec_coef_store.sv
../../../rtl/vec/gmb_vec_coef_clear.sv
../../../rtl/vec/gmb_vec_recip.sv
../../../rtl/vec/gmb_vec_diag.sv
../../../rtl/vec/gmb_vec_coef.sv
../../../rtl/vec/gmb_vec_update_ds.sv
../../../rtl/vec/gmb_vec_update_us_arith.sv
../../../rtl/vec/gmb_vec_update_us.sv
../../../rtl/vec/gmb_vec_update.sv
../../../rtl/vec/gmb_vec_ctl_pkg.sv
../../../rtl/vec/gmb_vec_ctl_counter.sv
../../../rtl/vec/gmb_vec_ctl_apb.sv
../../../rtl/vec/gmb_vec_ctl_window.sv
../../../rtl/vec/gmb_vec_ctl_diag.sv
../../../rtl/vec/gmb_vec_ctl_dir.sv
../../../rtl/vec/gmb_vec_ctl_global.sv
../../../rtl/vec/gmb_vec_ctl.sv
../../../rtl/vec/gmb_vec.sv
-F ../../chk/chk.f
../../chk/gmb_vec_buffer_chk.sv
../../chk/gmb_vec_matrix_chk.sv
../../chk/gmb_vec_coef_chk.sv
../../chk/gmb_vec_update_chk.sv
../../chk/gmb_vec_ctl_counter_chk.sv
../../chk/gmb_vec_ctl_chk.sv
../../tb/gmb_tb_if.sv
../../tb/gmb_tb_model_pkg.sv
../../tb/gmb_tb_util_pkg.sv
../../tb/gmb_tb_agents_pkg.sv
../../tb/gmb_tb_env_pkg.sv
../../tb/gmb_tb_tests_pkg.sv
../tb/gmb_vec_tb_if.sv
../tb/gmb_vec_tb_util_pkg.sv
../tb/gmb_vec_tb_agents_pkg.sv
../tb/gmb_vec_tb_model_pkg.sv
../tb/gmb_vec_tb_env_pkg.sv
gmb_vec_int_pkg.sv
tb_vec_int.sv
