// Files of this unit, one a line, relative to this list
gmb_feq_pkg.sv
gmb_feq_rotor_rom.sv
gmb_feq_rotor.sv
gmb_feq_recip_rom.sv
gmb_feq_mul.sv
gmb_feq_slicer.sv
gmb_feq_pipe.sv
gmb_feq_recip.sv
gmb_feq_train.sv
gmb_feq_adapt.sv
gmb_feq_lines.sv
gmb_feq_desc.sv
gmb_feq_records.sv
gmb_feq_framing.sv
gmb_feq_tables.sv
gmb_feq.sv
