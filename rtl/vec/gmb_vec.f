// Gambrel-VX, paths relative to this list
../common/gmb_reset_sync.sv
../common/gmb_ram_sp.sv
../common/gmb_fifo.sv
gmb_vec_pkg.sv
gmb_vec_buffer.sv
gmb_vec_matrix.sv
gmb_vec_coef.sv
gmb_vec_update.sv
gmb_vec_ctl.sv
gmb_vec.sv
