// Gambrel-VX units without the common wrappers, paths relative to this list
gmb_vec_pkg.sv
gmb_vec_buffer_banks.sv
gmb_vec_buffer_sets.sv
gmb_vec_buffer.sv
gmb_vec_sync.sv
gmb_vec_matrix_cmul.sv
gmb_vec_matrix_path.sv
gmb_vec_matrix_out.sv
gmb_vec_matrix_sets.sv
gmb_vec_matrix.sv
gmb_vec_coef_pend.sv
gmb_vec_coef_store.sv
gmb_vec_coef_clear.sv
gmb_vec_recip.sv
gmb_vec_diag.sv
gmb_vec_coef.sv
gmb_vec_update_ds.sv
gmb_vec_update_us_arith.sv
gmb_vec_update_us.sv
gmb_vec_update.sv
gmb_vec_ctl_pkg.sv
gmb_vec_ctl_counter.sv
gmb_vec_ctl_apb.sv
gmb_vec_ctl_window.sv
gmb_vec_ctl_diag.sv
gmb_vec_ctl_dir.sv
gmb_vec_ctl_global.sv
gmb_vec_ctl.sv
gmb_vec.sv
