// Unit testbench of the Goertzel engine
../../../rtl/pkg/gmb_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/trk/gmb_trk_pkg.sv
../../../rtl/trk/gmb_trk_goertzel.sv
../../chk/gmb_trk_chk.sv
tb_goertzel_harness.sv
tb_goertzel.sv
