// Integration bench: line card, vectoring block, both checker sets and both testbenches
-F ../../../rtl/gmb_eq_lc.f
-F ../../../rtl/vec/vec.f
-F ../../chk/chk.f
-F ../unit_chk.f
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
