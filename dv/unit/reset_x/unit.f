// Reset from an unknown state, both builds
-F ../../../rtl/gmb_eq_cpe.f
-F ../../../rtl/mem/mem_sim.f
tb_reset_x_build.sv
tb_reset_x.sv
