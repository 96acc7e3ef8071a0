// Pilot tracker
gmb_trk_pkg.sv
gmb_trk_goertzel.sv
gmb_trk_coef.sv
gmb_trk_phase.sv
gmb_trk_mul.sv
gmb_trk_watch.sv
gmb_trk_step.sv
gmb_trk_gear.sv
gmb_trk_request.sv
gmb_trk_slope.sv
gmb_trk_loop.sv
gmb_trk_regs.sv
gmb_trk.sv
