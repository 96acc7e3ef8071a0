// Bound checkers of the vectoring block, paths relative to this list
../chk/gmb_fifo_chk.sv
../chk/gmb_ram_sp_chk.sv
../chk/gmb_vec_buffer_chk.sv
../chk/gmb_vec_matrix_chk.sv
../chk/gmb_vec_coef_chk.sv
../chk/gmb_vec_update_chk.sv
../chk/gmb_vec_ctl_counter_chk.sv
../chk/gmb_vec_ctl_chk.sv
