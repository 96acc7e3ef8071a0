// Unit testbench of the common wrappers
-F ../../../rtl/common/common.f
-F ../../../rtl/mem/mem_sim.f
-F ../../chk/chk.f
tb_common_ram.sv
tb_common_fifo.sv
tb_common.sv
