// Unit testbench of the vectoring matrix
../../../rtl/common/gmb_reset_sync.sv
../../../rtl/common/gmb_ram_sp.sv
../../../rtl/common/gmb_fifo.sv
-F ../../../rtl/mem/mem_sim.f
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/vec/gmb_vec_sync.sv
../../../rtl/vec/gmb_vec_matrix_cmul.sv
../../../rtl/vec/gmb_vec_matrix_path.sv
../../../rtl/vec/gmb_vec_matrix_out.sv
../../../rtl/vec/gmb_vec_matrix_sets.sv
../../../rtl/vec/gmb_vec_matrix.sv
../../chk/gmb_fifo_chk.sv
../../chk/gmb_vec_matrix_chk.sv
tb_vec_matrix_harness.sv
tb_vec_matrix.sv
