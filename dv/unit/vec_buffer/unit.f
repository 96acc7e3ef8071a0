// Unit testbench of the vectoring buffer
-F ../../../rtl/mem/mem_sim.f
../../../rtl/common/gmb_ram_sp.sv
../../../rtl/common/gmb_fifo.sv
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/vec/gmb_vec_buffer_banks.sv
../../../rtl/vec/gmb_vec_buffer_sets.sv
../../../rtl/vec/gmb_vec_buffer.sv
../../chk/gmb_fifo_chk.sv
../../chk/gmb_vec_buffer_chk.sv
../../chk/gmb_vec_buffer_formal_chk.sv
tb_vec_buffer_harness.sv
tb_vec_buffer.sv
