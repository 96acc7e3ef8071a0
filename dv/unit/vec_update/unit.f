// Unit testbench of the vectoring update unit
../../../rtl/common/gmb_ram_sp.sv
../../../rtl/common/gmb_fifo.sv
-F ../../../rtl/mem/mem_sim.f
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/vec/gmb_vec_update_ds.sv
../../../rtl/vec/gmb_vec_update_us_arith.sv
../../../rtl/vec/gmb_vec_update_us.sv
../../../rtl/vec/gmb_vec_update.sv
../../chk/gmb_fifo_chk.sv
../../chk/gmb_ram_sp_chk.sv
../../chk/gmb_vec_update_chk.sv
tb_vec_update.sv
