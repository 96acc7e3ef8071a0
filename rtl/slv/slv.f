// Files of this unit, one a line, relative to this list
gmb_slv_pkg.sv
gmb_fp_add.sv
gmb_fp_mul.sv
gmb_fp_div.sv
gmb_fp_sqrt.sv
gmb_fp_from_int48.sv
gmb_fp_to_int18.sv
gmb_slv_queue.sv
gmb_slv_cor.sv
gmb_slv_issue.sv
gmb_slv_data.sv
gmb_slv_lanes.sv
gmb_slv_seq.sv
gmb_slv_scalar.sv
gmb_slv_taps.sv
gmb_slv.sv
