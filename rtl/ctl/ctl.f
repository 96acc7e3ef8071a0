// Control unit, package first
gmb_ctl_pkg.sv
gmb_ctl_counter.sv
gmb_ctl_irq.sv
gmb_ctl_pending.sv
gmb_ctl_train.sv
gmb_ctl_tseq.sv
gmb_ctl_seq.sv
gmb_ctl_slv.sv
gmb_ctl_slv_port.sv
gmb_ctl_apb.sv
gmb_ctl_line.sv
gmb_ctl_global.sv
gmb_ctl_tbl.sv
gmb_ctl_rec.sv
gmb_ctl.sv
