// Files of this unit, one a line, relative to this list
gmb_teq_coef.sv
gmb_teq_mac.sv
gmb_teq.sv
