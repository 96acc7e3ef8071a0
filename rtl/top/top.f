gmb_eq_core.sv
gmb_eq_cpe.sv
gmb_eq_lc.sv
