// Bound checkers of the vectoring block, paths relative to this list
../chk/gmb_fifo_chk.sv
../chk/gmb_ram_sp_chk.sv
-F unit_chk.f
