// Unit testbench of the solver's floating-point units
-F ../../../rtl/slv/slv.f
tb_fpu.sv
