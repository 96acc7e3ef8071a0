// Unit testbench of the coefficient stores
../../../rtl/common/gmb_ram_sp.sv
-F ../../../rtl/mem/mem_sim.f
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/vec/gmb_vec_coef_pend.sv
../../../rtl/vec/gmb_vec_coef_store.sv
../../../rtl/vec/gmb_vec_coef_clear.sv
../../../rtl/vec/gmb_vec_recip.sv
../../../rtl/vec/gmb_vec_diag.sv
../../../rtl/vec/gmb_vec_coef.sv
../../chk/gmb_vec_coef_chk.sv
tb_vec_coef_store.sv
tb_vec_coef_recip.sv
tb_vec_coef.sv
