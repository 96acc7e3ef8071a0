// Eigen-solver unit testbench
../../../rtl/pkg/gmb_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/mem/mem_sim.f
-F ../../../rtl/slv/slv.f
../../chk/gmb_fifo_chk.sv
../../chk/gmb_ram_sp_chk.sv
../../chk/gmb_slv_chk.sv
tb_slv.sv
