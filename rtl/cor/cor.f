// Correlator, package first, relative to this list
gmb_cor_pkg.sv
gmb_cor_seq.sv
gmb_cor_issue.sv
gmb_cor_lanes.sv
gmb_cor_mem.sv
gmb_cor.sv
