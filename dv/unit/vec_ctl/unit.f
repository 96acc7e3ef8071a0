// Unit testbench of the vectoring control
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/vec/gmb_vec_ctl_pkg.sv
../../../rtl/vec/gmb_vec_ctl_counter.sv
../../../rtl/vec/gmb_vec_ctl_apb.sv
../../../rtl/vec/gmb_vec_ctl_window.sv
../../../rtl/vec/gmb_vec_ctl_diag.sv
../../../rtl/vec/gmb_vec_ctl_dir.sv
../../../rtl/vec/gmb_vec_ctl_global.sv
../../../rtl/vec/gmb_vec_ctl.sv
../../chk/gmb_vec_ctl_counter_chk.sv
../../chk/gmb_vec_ctl_chk.sv
tb_vec_ctl.sv
