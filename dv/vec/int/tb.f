// Integration bench: line card, vectoring block, both checker sets and both testbenches
-F ../../../rtl/gmb_eq_lc.f
-F ../../../rtl/vec/vec.f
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
