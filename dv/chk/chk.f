// Bound checkers
gmb_fifo_chk.sv
gmb_ram_sp_chk.sv
gmb_afe_fifo_chk.sv
gmb_frm_timing_chk.sv
gmb_teq_chk.sv
gmb_ctl_chk.sv
gmb_feq_chk.sv
gmb_frm_buffer_chk.sv
gmb_cor_chk.sv
gmb_slv_chk.sv
gmb_ctl_slv_chk.sv
gmb_trk_chk.sv
