// Top-level testbench, paths relative to this list
gmb_tb_if.sv
gmb_tb_model_pkg.sv
gmb_tb_util_pkg.sv
gmb_tb_agents_pkg.sv
gmb_tb_env_pkg.sv
gmb_tb_tests_pkg.sv
gmb_tb_train_tests_pkg.sv
gmb_tb_slv_tests_pkg.sv
gmb_tb_track_tests_pkg.sv
gmb_tb_noise_tests_pkg.sv
gmb_tb_lines_tests_pkg.sv
gmb_tb_tseq_tests_pkg.sv
gmb_tb_seqfault_tests_pkg.sv
gmb_tb_signoff_tests_pkg.sv
tb_top.sv
