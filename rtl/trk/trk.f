// Pilot tracker
gmb_trk_pkg.sv
gmb_trk_goertzel.sv
