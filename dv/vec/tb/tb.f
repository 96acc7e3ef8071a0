// Top-level testbench of the vectoring block, paths relative to this list
gmb_vec_tb_if.sv
gmb_vec_tb_util_pkg.sv
gmb_vec_tb_agents_pkg.sv
gmb_vec_tb_model_pkg.sv
gmb_vec_tb_env_pkg.sv
gmb_vec_tb_tests_pkg.sv
gmb_vec_tb_flush_tests_pkg.sv
gmb_vec_tb_busy_tests_pkg.sv
tb_vec.sv
