// Reset of the vectoring block from an unknown state
-F ../../../rtl/vec/gmb_vec.f
-F ../../../rtl/mem/mem_sim.f
tb_reset_x_vec.sv
