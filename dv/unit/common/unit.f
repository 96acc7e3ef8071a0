// Unit testbench of the common wrappers
-F ../../../rtl/common/common.f
-F ../../../rtl/mem/mem_sim.f
../../chk/gmb_fifo_chk.sv
../../chk/gmb_ram_sp_chk.sv
tb_common_ram.sv
tb_common_fifo.sv
tb_common.sv
