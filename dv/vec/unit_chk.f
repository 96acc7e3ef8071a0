// Bound checkers of the vectoring units, paths relative to this list
../chk/gmb_vec_buffer_chk.sv
../chk/gmb_vec_matrix_chk.sv
../chk/gmb_vec_coef_chk.sv
../chk/gmb_vec_update_chk.sv
../chk/gmb_vec_ctl_counter_chk.sv
../chk/gmb_vec_ctl_chk.sv
../chk/gmb_vec_buffer_formal_chk.sv
../chk/gmb_vec_matrix_formal_chk.sv
../chk/gmb_vec_coef_formal_chk.sv
../chk/gmb_vec_update_formal_chk.sv
