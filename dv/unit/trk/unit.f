// Unit testbench of the pilot tracker
../../../rtl/pkg/gmb_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/mem/mem_sim.f
-F ../../../rtl/trk/trk.f
../../chk/gmb_trk_chk.sv
tb_trk_harness.sv
tb_trk.sv
